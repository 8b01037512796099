#!/usr/bin/env python3
# ============================================================================
# run.py : apply each mutant to a copy and run its test
# ============================================================================
"""Applies every row of dv/mutants/mutants.tsv whose unit is listed in
dv/mutants/active.txt to its own copy of rtl/, runs the row's test against
that copy and reports killed, survived or not run. A build error or a
wall-clock time-out is not a kill; a test failure, an assertion or the
testbench's cycle watchdog is. A row with a folder under dv/mutants/equiv runs
its equivalence proof instead, and passes only when the proof does."""

import argparse
import concurrent.futures
import os
import shutil
import subprocess
import sys
import tempfile
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
from mutation import apply_row  # noqa: E402
from run_tests import slot  # noqa: E402

TABLE = "dv/mutants/mutants.tsv"
ACTIVE = "dv/mutants/active.txt"
WAIVED = "dv/mutants/waived.txt"
KNOWN = "dv/known_failures.txt"


def read_words(path):
    if not os.path.exists(path):
        return {}
    entries = {}
    with open(path) as handle:
        for line in handle:
            line = line.split("#", 1)[0].strip()
            if line:
                key, _, reason = line.partition(" ")
                entries[key] = reason.strip()
    return entries


def call(command, cwd=None):
    """Runs a command and returns its exit code, its output, and its wall and
    CPU seconds (user and system of its whole process tree)."""
    start = time.time()
    with tempfile.TemporaryFile("w+") as output:
        process = subprocess.Popen(command, cwd=cwd, stdout=output, stderr=subprocess.DEVNULL,
                                   text=True)
        _, status, usage = os.wait4(process.pid, 0)
        process.returncode = os.waitstatus_to_exitcode(status)
        output.seek(0)
        text = output.read()
    return process.returncode, text, time.time() - start, usage.ru_utime + usage.ru_stime


def run_row(row, args):
    ident, unit, path, number, kind, operator, old, new, test = row
    work = os.path.abspath(os.path.join("build", "mutants", ident))
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    shutil.copytree("rtl", os.path.join(work, "rtl"))
    for name in ("dv", "model", "sw"):
        if os.path.exists(name):
            os.symlink(os.path.abspath(name), os.path.join(work, name))

    target = os.path.join(work, path)
    with open(target) as handle:
        lines = handle.read().split("\n")
    lines = apply_row(lines, int(number), old, new)
    if lines is None:
        return ident, "line gone", "", (0.0, 0.0)
    with open(target, "w") as handle:
        handle.write("\n".join(lines))

    command = [sys.executable, os.path.abspath("dv/run_tests.py"), "--tests", test.split("/")[0],
               "--only", test, "--jobs", "1", "--sim-build", args.sim_build,
               "--build-dir", "build", "--run-timeout", str(args.run_timeout)]
    for file_list in args.file_lists:
        command += ["--file-list", file_list]
    _, text, seconds, cpu = call(command, cwd=work)
    spent = (seconds, cpu)
    if "build failed" in text:
        return ident, "build error", text, spent
    if "could not make" in text or "no runs listed" in text:
        return ident, "not run", text, spent
    if "wall-clock time-out" in open_logs(work):
        return ident, "time-out", text, spent
    # A run that is a known failure fails without the mutant too, so it kills nothing
    if "KNOWN FAILURE" in text:
        return ident, "not run", text, spent
    if " FAIL " in text:
        return ident, "killed", text, spent
    if " PASS " in text:
        return ident, "survived", text, spent
    return ident, "not run", text, spent


def prove_row(ident):
    """Runs the row's equivalence proof of dv/mutants/equiv/<ID>."""
    with slot():
        code, text, seconds, cpu = call([sys.executable, "dv/mutants/equiv/prove.py", ident])
    proved = code == 0 and "PROVED" in text
    outcome = "proved equivalent" if proved else "equivalence proof failed"
    return ident, outcome, text, (seconds, cpu)


def open_logs(work):
    text = ""
    for folder, _, files in os.walk(os.path.join(work, "build", "logs")):
        for name in files:
            with open(os.path.join(folder, name), errors="replace") as handle:
                text += handle.read()
    return text


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim-build", required=True)
    parser.add_argument("--file-list", dest="file_lists", action="append", default=[])
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--run-timeout", type=int, default=900)
    parser.add_argument("--all", action="store_true", help="run every row, not only active units")
    parser.add_argument("--only", nargs="*", default=[], help="run only these rows")
    parser.add_argument("--proofs", choices=("all", "only", "none"), default="all",
                        help="rows with an equivalence proof: run them too, alone or not")
    args = parser.parse_args()

    with open(TABLE) as handle:
        rows = [line.rstrip("\n").split("\t") for line in handle
                    if not line.startswith("#")][1:]
    active = read_words(ACTIVE)
    waived = read_words(WAIVED)
    known = read_words(KNOWN)
    selected = [row for row in rows if args.all or row[1] in active]
    if args.only:
        selected = [row for row in selected if row[0] in args.only]

    def has_proof(row):
        return os.path.isdir(os.path.join("dv", "mutants", "equiv", row[0]))

    # Proofs first, because the longest of them outlasts the simulations
    if args.proofs == "only":
        selected = [row for row in selected if has_proof(row)]
    elif args.proofs == "none":
        selected = [row for row in selected if not has_proof(row)]
    selected.sort(key=lambda row: not has_proof(row))

    def one_row(row):
        if has_proof(row):
            return prove_row(row[0])
        return run_row(row, args)

    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        outcomes = list(pool.map(one_row, selected))

    passed = failed = listed = 0
    for ident, outcome, _, (seconds, cpu) in outcomes:
        if outcome in ("killed", "proved equivalent"):
            passed += 1
        elif outcome == "survived" and ident in waived:
            passed += 1
            outcome = "survived, waived: " + waived[ident]
        elif outcome == "survived" and "mutant/" + ident in known:
            listed += 1
            outcome = "survived, a known issue: " + known["mutant/" + ident]
        else:
            failed += 1
        print("mutant %-4s %-40s %7.1f s %8.1f CPU s" % (ident, outcome, seconds, cpu))
    if listed:
        print("%d survivors are listed in the README's known issues" % listed)
    skipped = sum(1 for row in rows if not (args.all or row[1] in active))
    if skipped:
        print("%d rows not run: their units have not joined (dv/mutants/active.txt)" % skipped)
    print("%d passed, %d failed" % (passed, failed))
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
