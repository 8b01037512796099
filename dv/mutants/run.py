#!/usr/bin/env python3
# ============================================================================
# run.py : apply the mutants to copies of rtl/ and run their tests
# ============================================================================
"""Runs every row of dv/mutants/mutants.tsv whose unit is listed in
dv/mutants/active.txt against a copy of rtl/ with the row applied, and
reports killed, survived or not run. A build error or a wall-clock time-out
is not a kill; a test failure, an assertion or the testbench's cycle watchdog
is. A row with a folder under dv/mutants/equiv runs its equivalence proof
instead, and passes only when the proof does.

The rows of one testbench share one copy and one build: each row's line is
written with its old and its new text behind the selector of
dv/mutants/selector_pkg.sv (mutation.guard_row), which the run's plusarg
+mutant=<row's place in the table> sets. The copy's tests first run with the
selector off and must pass; then each row runs its test with its selector.
A row whose line cannot take the selector, the only such row of its
testbench, or a row whose shared build or unselected test fails, is applied
to a copy of its own and built alone. A line 'mutant <testbench> ...' gives
the CPU time of each shared build with its unselected runs."""

import argparse
import concurrent.futures
import functools
import os
import shutil
import subprocess
import sys
import tempfile
import time
import types

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
import run_tests  # noqa: E402
from mutation import apply_row, guard_row, scan  # noqa: E402
from run_tests import read_lines, slot, split_run  # noqa: E402

TABLE = "dv/mutants/mutants.tsv"
ACTIVE = "dv/mutants/active.txt"
WAIVED = "dv/mutants/waived.txt"
KNOWN = "dv/known_failures.txt"
SELECTOR = "dv/mutants/selector_pkg.sv"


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


def make_copy(work):
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    shutil.copytree("rtl", os.path.join(work, "rtl"))
    for name in ("dv", "model", "sw"):
        if os.path.exists(name):
            os.symlink(os.path.abspath(name), os.path.join(work, name))


def test_command(args, tests, file_lists=(), plusargs=()):
    """run_tests.py building one testbench in a copy and running tests there."""
    command = [sys.executable, os.path.abspath("dv/run_tests.py"), "--tests",
               tests[0].split("/")[0], "--only"] + tests + [
               "--jobs", "1", "--sim-build", args.sim_build, "--build-dir", "build",
               "--run-timeout", str(args.run_timeout)]
    for file_list in list(file_lists) + args.file_lists:
        command += ["--file-list", file_list]
    if plusargs:
        command += ["--plusargs"] + list(plusargs)
    return command


def run_row(row, args):
    ident, unit, path, number, kind, operator, old, new, test = row
    work = os.path.abspath(os.path.join(args.work, ident))
    make_copy(work)
    target = os.path.join(work, path)
    with open(target) as handle:
        lines = handle.read().split("\n")
    lines = apply_row(lines, int(number), old, new)
    if lines is None:
        return ident, "line gone", "", (0.0, 0.0)
    with open(target, "w") as handle:
        handle.write("\n".join(lines))

    _, text, seconds, cpu = call(test_command(args, [test]), cwd=work)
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


def find_run(test):
    """The run line (name, -G words, plusargs) of a test 'testbench/run'."""
    bench, name = test.split("/", 1)
    for listing in ("runs.txt", "regress.txt"):
        for run in map(split_run, read_lines(os.path.join("dv", bench, listing))):
            if run[0] == name:
                return run
    return None


def plan_guards(rows, numbers):
    """The guarded line of each row that can take the selector: (file, index,
    line) by row id. Each check failed leaves the row to be built alone."""
    guards, files, taken = {}, {}, set()
    for ident, _, path, number, _, _, old, new, test in rows:
        run = find_run(test)
        if not path.startswith("rtl/") or not os.path.isfile(path) or not run or run[1]:
            continue
        if path not in files:
            with open(path) as handle:
                lines = handle.read().split("\n")
            files[path] = lines, scan(lines)
        lines, states = files[path]
        guard = guard_row(lines, int(number), old, new, numbers[ident], states)
        single = apply_row(lines, int(number), old, new)
        if guard is None or single is None or (path, guard[0]) in taken:
            continue
        # The row alone changes that one line and no other, and the guard
        # stays on that line
        changed = [index for index, line in enumerate(lines) if single[index] != line]
        if changed != [guard[0]] or len(single) != len(lines) or "\n" in guard[1]:
            continue
        taken.add((path, guard[0]))
        guards[ident] = (path,) + guard
    return guards


def run_group(bench, rows, guards, numbers, args, known):
    """Builds the copy of one testbench with its rows behind the selector and
    runs its tests with the selector off. Gives the build's line and the
    rows' runs, or their builds alone for the tests that failed."""
    work = os.path.abspath(os.path.join(args.work, "selector_" + bench))
    make_copy(work)
    for path in sorted({guards[row[0]][0] for row in rows}):
        target = os.path.join(work, path)
        with open(target) as handle:
            lines = handle.read().split("\n")
        for row in rows:
            if guards[row[0]][0] == path:
                lines[guards[row[0]][1]] = guards[row[0]][2]
        with open(target, "w") as handle:
            handle.write("\n".join(lines))
    with open(os.path.join(work, "selector.f"), "w") as handle:
        handle.write(SELECTOR + "\n")

    tests = sorted({row[8] for row in rows})
    _, text, seconds, cpu = call(test_command(args, tests, ["selector.f"], ["+mutant=0"]),
                                 cwd=work)
    states = {words[0]: words[1] for words in map(str.split, text.splitlines())
              if len(words) > 1 and words[0] in tests}
    passing = [test for test in tests if states.get(test) in ("PASS", "KNOWN")]
    binary = os.path.join(work, "build", "sim", bench, "default", "sim")
    if "build failed" in text or not os.path.exists(binary):
        passing = []
        note = "selector build failed, %d rows built alone" % len(rows)
    elif len(passing) < len(tests):
        note = "unselected %s failed, rows built alone" % " ".join(
            sorted(set(tests) - set(passing)))
    else:
        note = "selector build, %d rows, unselected runs: %d" % (len(rows), len(tests))
    tasks = [functools.partial(run_selected, row, numbers[row[0]], binary, work, args, known)
             if row[8] in passing else functools.partial(single, run_row, row, args)
             for row in rows]
    return [("build " + bench, note, text, (seconds, cpu))], tasks


def run_selected(row, number, binary, work, args, known):
    """Runs the row's test on the shared build with the row's selector."""
    ident, test = row[0], row[8]
    bench, name = test.split("/", 1)
    settings = types.SimpleNamespace(run_timeout=args.run_timeout,
                                     plusargs=["+mutant=%d" % number])
    # The simulator's options of run_tests' own runs, at its default seed
    command = [binary, "+verilator+rand+reset+2", "+verilator+seed+1"]
    passed, seconds, cpu, log_path = run_tests.simulate(
        settings, bench, name + "." + ident, command, find_run(test)[2],
        os.path.join(work, "build"))
    with open(log_path, errors="replace") as handle:
        text = handle.read()
    if "wall-clock time-out" in text:
        outcome = "time-out"
    elif passed:
        outcome = "survived"
    elif test in known:
        outcome = "not run"
    else:
        outcome = "killed"
    return [(ident, outcome, text, (seconds, cpu))], []


def single(function, *args):
    return [function(*args)], []


def work_through(tasks, jobs):
    """Runs tasks on jobs threads. A task gives its outcomes and the tasks
    that follow from it."""
    outcomes = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, jobs)) as pool:
        pending = {pool.submit(task) for task in tasks}
        while pending:
            done, pending = concurrent.futures.wait(
                pending, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                found, more = future.result()
                outcomes += found
                pending |= {pool.submit(task) for task in more}
    return outcomes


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
    parser.add_argument("--alone", action="store_true",
                        help="build every row in a copy of its own, no selector")
    parser.add_argument("--work", default=os.path.join("build", "mutants"),
                        help="folder of the copies")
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

    # Testbenches of two rows or more that take the selector share a build
    numbers = {row[0]: place for place, row in enumerate(rows, 1)}
    simulated = [row for row in selected if not has_proof(row)]
    guards = {} if args.alone else plan_guards(simulated, numbers)
    benches = {}
    for row in simulated:
        if row[0] in guards:
            benches.setdefault(row[8].split("/")[0], []).append(row)
    benches = {bench: group for bench, group in benches.items() if len(group) > 1}
    shared = {row[0] for group in benches.values() for row in group}
    tasks = [functools.partial(single, prove_row, row[0]) for row in selected if has_proof(row)]
    tasks += [functools.partial(run_group, bench, group, guards, numbers, args, known)
              for bench, group in benches.items()]
    tasks += [functools.partial(single, run_row, row, args)
              for row in simulated if row[0] not in shared]
    outcomes = work_through(tasks, args.jobs)

    # Shared builds first, then the rows in the order of the table
    order = {row[0]: place for place, row in enumerate(selected)}
    for name, note, _, (seconds, cpu) in outcomes:
        if name not in order:
            print("mutant %-4s %-40s %7.1f s %8.1f CPU s" % (name.split()[1], note, seconds, cpu))
    outcomes = sorted((entry for entry in outcomes if entry[0] in order),
                      key=lambda entry: order[entry[0]])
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
