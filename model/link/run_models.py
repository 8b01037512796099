#!/usr/bin/env python3
# =============================================================================
# run_models.py : check the link models and their undone fixes
# =============================================================================

import argparse
import pathlib
import re
import resource
import shutil
import subprocess
import sys
import time

HERE = pathlib.Path(__file__).resolve().parent
CPU_LIMIT_S = 300
WALL_LIMIT_S = 3 * CPU_LIMIT_S
MEMORY_LIMIT = 3 << 30


def limit_child():
    resource.setrlimit(resource.RLIMIT_CPU, (CPU_LIMIT_S, CPU_LIMIT_S + 5))
    resource.setrlimit(resource.RLIMIT_AS, (MEMORY_LIMIT, MEMORY_LIMIT))


def run(cmd, log, **kwargs):
    with open(log, "w") as out:
        return subprocess.run(cmd, stdout=out, stderr=subprocess.STDOUT, **kwargs)


def check(name, source, work):
    """Build and run one model. Returns (outcome, detail), where outcome is
    'clean', 'error' or 'broken'."""
    work.mkdir(parents=True, exist_ok=True)
    c_file, binary = work / f"{name}.c", work / name

    if run(["rumur", "--threads", "1", "--output", str(c_file), str(source)],
           work / "rumur.log").returncode:
        return "broken", f"rumur failed, see {work / 'rumur.log'}"
    if run(["cc", "-O2", "-mcx16", "-o", str(binary), str(c_file), "-lpthread"],
           work / "cc.log").returncode:
        return "broken", f"cc failed, see {work / 'cc.log'}"

    log = work / "run.log"
    before = resource.getrusage(resource.RUSAGE_CHILDREN)
    start = time.monotonic()
    try:
        result = run([str(binary)], log, preexec_fn=limit_child,
                     timeout=WALL_LIMIT_S)
    except subprocess.TimeoutExpired:
        return "broken", f"timed out after {WALL_LIMIT_S} s wall"
    wall = time.monotonic() - start
    after = resource.getrusage(resource.RUSAGE_CHILDREN)
    cpu = (after.ru_utime - before.ru_utime) + (after.ru_stime - before.ru_stime)

    text = log.read_text(errors="replace")
    states = re.search(r"^\s*(\d+) states, \d+ rules fired", text, re.M)
    figures = f"{states.group(1) if states else '?'} states, " \
              f"{cpu:.0f} s cpu, {wall:.0f} s wall"

    if result.returncode < 0:
        return "broken", f"killed by signal {-result.returncode} ({figures})"
    if cpu > CPU_LIMIT_S:
        return "broken", f"over the {CPU_LIMIT_S} s limit ({figures})"
    if result.returncode == 0 and re.search(r"^\s*No error found\.", text, re.M):
        return "clean", figures
    if result.returncode == 1 and re.search(r"^\s*\d+ error\(s\) found\.", text, re.M):
        message = (re.search(r"error trace for the error:\s*\n\s*(.+)", text)
                   or re.search(r"^\s*(liveness property .+ violated)", text, re.M))
        rules = re.findall(r"^(Rule .+) fired\.$", text, re.M)
        detail = message.group(1).strip() if message else "no message"
        detail = re.sub(r"\S*/(\w+\.m:)", r"\1", detail)
        if rules:
            detail += f"; last rule: {rules[-1]}"
        return "error", f"{detail} ({figures})"
    return "broken", f"exit {result.returncode}, unrecognised output in {log}"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=HERE.parents[1] / "build" / "model",
                        type=pathlib.Path)
    parser.add_argument("only", nargs="*", help="model or patch names to run")
    args = parser.parse_args()

    for tool in ("rumur", "cc", "patch"):
        if shutil.which(tool) is None:
            print(f"FAIL  {tool} not found")
            print("0 passed, 1 failed")
            return 1

    items = [(path.stem, path, None) for path in sorted(HERE.glob("*.m"))]
    for patch in sorted((HERE / "bugs").glob("*.patch")):
        model = HERE / (patch.stem.split("_", 1)[0] + ".m")
        items.append((patch.stem, model, patch))
    if args.only:
        items = [item for item in items if item[0] in args.only]

    passed = failed = 0
    for name, model, patch in items:
        work = args.build.resolve() / name
        source = model
        if patch is not None:
            work.mkdir(parents=True, exist_ok=True)
            source = work / model.name
            if not model.exists():
                outcome, detail = "broken", f"no model {model.name}"
            elif run(["patch", "-s", "-o", str(source), str(model), str(patch)],
                     work / "patch.log").returncode:
                outcome, detail = "broken", f"patch does not apply, see {work / 'patch.log'}"
            else:
                outcome, detail = check(name, source, work)
            good = outcome == "error"
            if outcome == "clean":
                detail = f"no counterexample ({detail})"
        else:
            outcome, detail = check(name, source, work)
            good = outcome == "clean"

        passed += good
        failed += not good
        print(f"{'PASS' if good else 'FAIL'}  {name:<28} {detail}", flush=True)

    print(f"{passed} passed, {failed} failed")
    return 1 if failed or not items else 0


if __name__ == "__main__":
    sys.exit(main())
