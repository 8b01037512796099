#!/usr/bin/env python3
# ============================================================================
# run_tests.py : build and run the testbenches, count results
# ============================================================================
"""Builds every listed testbench, runs each line of its runs.txt and prints
one result line per run and a closing 'N passed, N failed' line. With
--regress the lines of each testbench's regress.txt run as well, the extra
seeds and long runs that only the full regression takes. --only picks runs
from both lists.

A run passes when the simulation exits with 0 and prints TEST PASSED. Runs
named in dv/known_failures.txt are reported as known failures and do not
count as failed; they stay listed in the README's known issues. Builds
take --coverage-flags unless all their runs are listed in --coverage-skip,
and with --coverage-dir each run of an instrumented build writes its coverage
data to a file of its own there, and results.txt in the build folder keeps the
result lines for make coverage. A testbench's build_options.txt adds
options to its builds in the first simulator. A line that starts with -G
parameters adds its options only to the builds that set all of them."""

import argparse
import contextlib
import fcntl
import functools
import heapq
import os
import shlex
import signal
import subprocess
import sys
import threading
import time

ROOT = os.getcwd()
TIMES = []
SESSIONS = set()

# ----------------------------------------------------------------------------
# Inputs
# ----------------------------------------------------------------------------


def read_lines(path):
    if not os.path.exists(path):
        return []
    lines = []
    with open(path) as handle:
        for line in handle:
            line = line.split("#", 1)[0].strip()
            if line:
                lines.append(line)
    return lines


def known_failures():
    known = {}
    for line in read_lines(os.path.join(ROOT, "dv", "known_failures.txt")):
        name, _, reason = line.partition(" ")
        known[name] = reason.strip()
    return known


# ----------------------------------------------------------------------------
# Steps
# ----------------------------------------------------------------------------


def run(command, log_path, timeout, times=None, label=""):
    """Runs one command in a session of its own and returns its exit code,
    wall seconds and CPU seconds (user and system of its whole process tree).
    A time-out ends the whole session, compilers and solvers included."""
    os.makedirs(os.path.dirname(log_path), exist_ok=True)
    with slot(), open(log_path, "w") as log:
        start = time.time()
        log.write("$ " + " ".join(shlex.quote(word) for word in command) + "\n")
        log.flush()
        process = subprocess.Popen(command, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        SESSIONS.add(process.pid)
        expired = threading.Event()

        def stop():
            expired.set()
            try:
                os.killpg(process.pid, signal.SIGKILL)
            except ProcessLookupError:
                pass

        timer = threading.Timer(timeout, stop)
        timer.start()
        _, status, usage = os.wait4(process.pid, 0)
        timer.cancel()
        SESSIONS.discard(process.pid)
        process.returncode = code = os.waitstatus_to_exitcode(status)
        seconds = time.time() - start
        cpu = usage.ru_utime + usage.ru_stime
        if expired.is_set():
            log.write("\nwall-clock time-out after %d s\n" % timeout)
            code = -1
        log.write("\n%.1f s, %.1f CPU s\n" % (seconds, cpu))
    if times is not None:
        times.append((label, seconds, cpu))
    return code, seconds, cpu


@contextlib.contextmanager
def slot():
    """Holds one of the lock files in the folder CI_SLOTS names, where CI
    keeps one per core, so that the stages running side by side never run
    more builds, runs and proofs together than there are cores."""
    folder = os.environ.get("CI_SLOTS")
    if not folder:
        yield
        return
    names = sorted(os.listdir(folder))
    while True:
        for name in names:
            handle = open(os.path.join(folder, name), "a")
            try:
                fcntl.flock(handle, fcntl.LOCK_EX | fcntl.LOCK_NB)
            except BlockingIOError:
                handle.close()
                continue
            try:
                yield
            finally:
                handle.close()
            return
        time.sleep(0.5)


def stop_all(signum, frame):
    """Ends every build and run still going when the runner is stopped."""
    for pid in list(SESSIONS):
        try:
            os.killpg(pid, signal.SIGKILL)
        except ProcessLookupError:
            pass
    sys.exit(128 + signum)


def read_runs(test, regress):
    """Run lines of a testbench, those of regress.txt after runs.txt when
    regress is set."""
    lines = read_lines(os.path.join(ROOT, "dv", test, "runs.txt"))
    if regress:
        lines += read_lines(os.path.join(ROOT, "dv", test, "regress.txt"))
    return [split_run(line) for line in lines]


def split_run(line):
    words = shlex.split(line)
    compile_args = [word for word in words[1:] if word.startswith("-G")]
    plusargs = [word for word in words[1:] if not word.startswith("-G")]
    return words[0], tuple(compile_args), plusargs


def build(args, test, compile_args, build_dir, instrument):
    tag = "default" if not compile_args else "_".join(a[2:].replace("=", "") for a in compile_args)
    obj_dir = os.path.join(build_dir, "sim", test, tag)
    os.makedirs(obj_dir, exist_ok=True)
    flags = shlex.split(args.coverage_flags) if instrument else []
    command = shlex.split(args.sim_build) + flags + [
        "--top-module", "tb_" + test,
        "-Mdir", obj_dir,
        "-o", "sim",
    ] + list(compile_args) + args.build_params.get(test, [])
    params = set(compile_args) | set(args.build_params.get(test, []))
    for line in read_lines(os.path.join(ROOT, "dv", test, "build_options.txt")):
        words = shlex.split(line)
        count = next((index for index, word in enumerate(words) if not word.startswith("-G")),
                     len(words))
        if set(words[:count]) <= params:
            command += words[count:]
    for file_list in args.file_lists + [os.path.join("dv", test, "tb.f")]:
        command += ["-f", file_list]
    code, _, _ = run(command, os.path.join(build_dir, "logs", test, "build_" + tag + ".log"),
                     args.build_timeout, TIMES, "build %s/%s" % (test, tag))
    return (os.path.join(obj_dir, "sim") if code == 0 else None), tag


def simulate(args, test, name, command, plusargs, build_dir):
    """Runs one simulation and judges it by its exit code and closing line."""
    vec_root = os.path.join(build_dir, "vec", test)
    command = command + [word.replace("@vec/", vec_root + "/") for word in plusargs]
    command = command + args.plusargs
    log_path = os.path.join(build_dir, "logs", test, name + ".log")
    code, seconds, cpu = run(command, log_path, args.run_timeout, TIMES, "run %s/%s" % (test, name))
    with open(log_path) as log:
        text = log.read()
    passed = code == 0 and "TEST PASSED" in text and "TEST FAILED" not in text
    return passed, seconds, cpu, log_path


def needed_vectors(run_line):
    return {word.split("@vec/", 1)[1].split("/", 1)[0]
            for word in run_line[2] if "@vec/" in word}


def run_steps(steps, jobs):
    """Runs (priority, key, function, waits) steps on jobs threads, each step
    once every step named in its waits is done, and returns the result of
    every step by its key."""
    ready = []
    waiting = {key: set(waits) for _, key, _, waits in steps}
    waiters = {}
    for priority, key, function, waits in steps:
        for other in waits:
            waiters.setdefault(other, []).append(key)
    entries = {key: (priority, key, function) for priority, key, function, _ in steps}
    for key, waits in waiting.items():
        if not waits:
            heapq.heappush(ready, entries[key][:2])
    outcomes = {}
    lock = threading.Condition()
    running = [0]

    def worker():
        while True:
            with lock:
                while not ready and running[0] and len(outcomes) < len(steps):
                    lock.wait()
                if not ready:
                    lock.notify_all()
                    return
                _, key = heapq.heappop(ready)
                running[0] += 1
            try:
                outcome = entries[key][2]()
            except Exception as error:  # noqa: BLE001
                outcome = (key[1] + "/" + str(key[2]), False, "runner error: %s" % error)
            with lock:
                outcomes[key] = outcome
                running[0] -= 1
                for other in waiters.get(key, []):
                    waiting[other].discard(key)
                    if not waiting[other]:
                        heapq.heappush(ready, entries[other][:2])
                lock.notify_all()

    threads = [threading.Thread(target=worker, daemon=True) for _ in range(jobs)]
    for thread in threads:
        thread.start()
    for thread in threads:
        while thread.is_alive():
            thread.join(1.0)
    return outcomes


def run_command(args, test, compile_args):
    """Command of a simulator that builds and runs in one step."""
    command = shlex.split(args.sim_run) + ["--top", "tb_" + test, "--seed", str(args.seed)]
    command += list(compile_args) + args.build_params.get(test, [])
    for file_list in args.file_lists + [os.path.join("dv", test, "tb.f")]:
        command += ["-f", file_list]
    return command


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--tests", nargs="+", required=True)
    parser.add_argument("--sim-build", help="simulator build command (build, then run)")
    parser.add_argument("--sim-run", help="simulator command that builds and runs at once")
    parser.add_argument("--file-list", dest="file_lists", action="append", default=[])
    parser.add_argument("--top-params", default="", help="-G words for tb_top")
    parser.add_argument("--build-dir", default="build/test")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--build-jobs", type=int, help="builds at once, --jobs if not given")
    parser.add_argument("--build-timeout", type=int, default=3600)
    parser.add_argument("--run-timeout", type=int, default=1800)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--plusargs", nargs="*", default=[], help="added to every run")
    parser.add_argument("--only", nargs="*", default=[], help="run only these test/run names, "
                        "taken from both lists")
    parser.add_argument("--regress", action="store_true", help="also run each testbench's "
                        "regress.txt")
    parser.add_argument("--coverage-dir", help="coverage data folder of an instrumented build")
    parser.add_argument("--coverage-flags", default="", help="simulator build options that "
                        "instrument a build for coverage")
    parser.add_argument("--coverage-skip", help="runs left out of coverage, built without it")
    args = parser.parse_args()
    for signum in (signal.SIGTERM, signal.SIGINT, signal.SIGHUP):
        signal.signal(signum, stop_all)
    args.build_params = {"top": shlex.split(args.top_params)}
    build_dir = os.path.join(ROOT, args.build_dir)
    known = known_failures()
    coverage_dir = os.path.join(ROOT, args.coverage_dir) if args.coverage_dir else None
    coverage_skip = set()
    if args.coverage_skip:
        coverage_skip = {line.split()[0] for line in read_lines(args.coverage_skip)}
    if coverage_dir:
        os.makedirs(coverage_dir, exist_ok=True)

    # Every vector set, build and run is a step of its own. A run starts as
    # soon as its build and vectors are done, and the largest builds start
    # first, so that the long runs do not wait behind the other builds.
    plan = {}
    doubled = []
    for test in args.tests:
        runs = read_runs(test, args.regress or bool(args.only))
        # A name given twice fails and only its first line runs
        names = [run_line[0] for run_line in runs]
        doubled += sorted({test + "/" + name for name in names if names.count(name) > 1})
        runs = [run_line for index, run_line in enumerate(runs)
                if run_line[0] not in names[:index]]
        if args.only:
            runs = [run_line for run_line in runs if test + "/" + run_line[0] in args.only]
        plan[test] = runs
    vector_lines = {}
    for test in args.tests:
        for line in read_lines(os.path.join(ROOT, "dv", test, "vectors.txt")):
            words = shlex.split(line)
            vector_lines[(test, words[0])] = words[1:]

    binaries = {}
    vector_failures = set()

    def vectors_step(test, name):
        out_dir = os.path.join(build_dir, "vec", test, name)
        command = [sys.executable, "model/mps_model.py"] + vector_lines[(test, name)] + [
            "--out", out_dir]
        code, _, _ = run(command, os.path.join(build_dir, "logs", test, "vec_" + name + ".log"),
                         args.run_timeout, TIMES, "vectors %s/%s" % (test, name))
        if code != 0:
            vector_failures.add((test, name))

    def build_step(test, compile_args):
        # A build whose runs are all left out of coverage is built plain
        instrument = any(run_line[1] == compile_args
                         and test + "/" + run_line[0] not in coverage_skip
                         for run_line in plan[test])
        with build_limit:
            binaries[(test, compile_args)] = build(args, test, compile_args, build_dir,
                                                   instrument)

    def run_step(test, run_line):
        name, compile_args, plusargs = run_line
        full = test + "/" + name
        missing = sorted(vector for vector in needed_vectors(run_line)
                         if (test, vector) in vector_failures
                         or (test, vector) not in vector_lines)
        if missing:
            return (full, False, "could not make vectors " + " ".join(missing))
        if args.sim_run:
            command = run_command(args, test, compile_args)
        else:
            binary, tag = binaries.get((test, compile_args), (None, "?"))
            if binary is None:
                return (full, False, "build failed, see logs/%s/build_%s.log" % (test, tag))
            command = [binary, "+verilator+rand+reset+2", "+verilator+seed+%d" % args.seed]
            if args.coverage_dir and full not in coverage_skip:
                data = os.path.join(coverage_dir, "%s__%s.dat" % (test, name))
                if os.path.exists(data):
                    os.remove(data)
                command.append("+verilator+coverage+file+" + data)
        passed, seconds, cpu, log_path = simulate(args, test, name, command, plusargs, build_dir)
        return (full, passed, "%.1f s, %.1f CPU s, %s" % (seconds, cpu,
                                                          os.path.relpath(log_path, ROOT)))

    def ports(compile_args, test):
        words = list(compile_args) + args.build_params.get(test, [])
        return max([int(word.split("=")[1]) for word in words
                    if word.startswith("-GNUM_PORTS=")] or [0])

    # Steps with what each waits for, in order of priority
    steps = []
    for test in args.tests:
        if not args.sim_run:
            for compile_args in sorted({run_line[1] for run_line in plan[test]}):
                count = sum(1 for run_line in plan[test] if run_line[1] == compile_args)
                steps.append(((0, -ports(compile_args, test), -count), ("build", test, compile_args),
                              functools.partial(build_step, test, compile_args), set()))
        for vector in sorted({vector for run_line in plan[test]
                              for vector in needed_vectors(run_line)}):
            if (test, vector) in vector_lines:
                steps.append(((1, 0, 0), ("vectors", test, vector),
                              functools.partial(vectors_step, test, vector), set()))
    for order, test in enumerate(args.tests):
        for index, run_line in enumerate(plan[test]):
            waits = {("vectors", test, vector) for vector in needed_vectors(run_line)
                     if (test, vector) in vector_lines}
            if not args.sim_run:
                waits.add(("build", test, run_line[1]))
            steps.append(((2, order, index), ("run", test, run_line[0]),
                          functools.partial(run_step, test, run_line), waits))

    build_limit = threading.Semaphore(max(1, args.build_jobs or args.jobs))
    outcomes = run_steps(steps, max(1, args.jobs))
    results = []
    for test in args.tests:
        if not plan[test]:
            results.append((test + "/runs", False, "no runs listed"))
    results += [(name, False, "run name listed twice") for name in doubled]
    results += [outcomes[key] for _, key, _, _ in steps if key[0] == "run"]

    passed = failed = expected = 0
    lines = []
    for name, ok, detail in results:
        if ok:
            passed += 1
            state = "PASS (listed as a known failure)" if name in known else "PASS"
        elif name in known:
            expected += 1
            state = "KNOWN FAILURE (%s)" % known[name]
        else:
            failed += 1
            state = "FAIL"
        lines.append("%-40s %s  %s" % (name, state, detail))
    if expected:
        lines.append("%d known failures, listed in the README's known issues" % expected)
    lines.append("%d passed, %d failed" % (passed, failed))
    print("\n".join(lines))
    with open(os.path.join(build_dir, "results.txt"), "w") as handle:
        handle.write("\n".join(lines) + "\n")

    # CPU time of every step, largest first
    with open(os.path.join(build_dir, "times.txt"), "w") as handle:
        handle.write("%-48s %9s %9s\n" % ("step", "wall s", "CPU s"))
        for label, seconds, cpu in sorted(TIMES, key=lambda entry: -entry[2]):
            handle.write("%-48s %9.1f %9.1f\n" % (label, seconds, cpu))
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
