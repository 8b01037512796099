#!/usr/bin/env python3
# ============================================================================
# prove.py : build a mutant copy and run its equivalence proof
# ============================================================================
"""Writes the design files named in dv/mutants/equiv/<ID>/files.txt to a work
folder, applies row <ID> of the mutant table to its file, renames every module
defined in the mutated copies with the suffix _mutant (instances too), copies
the folder's harness, scripts and lists there and runs each proof, an .sby
job or a yosys script (.ys) that ends in equiv_status -assert. Prints PROVED
or FAILED with the status; anything but a passing proof is FAILED."""

import argparse
import os
import re
import shutil
import subprocess
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))
import mutation  # noqa: E402

TABLE = "dv/mutants/mutants.tsv"


def table_row(ident):
    with open(TABLE) as handle:
        for line in handle:
            fields = line.rstrip("\n").split("\t")
            if fields[0] == ident:
                return fields
    sys.exit("no row %s in %s" % (ident, TABLE))


def apply_row(text, row):
    lines = mutation.apply_row(text.split("\n"), int(row[3]), row[6], row[7])
    if lines is None:
        sys.exit("row %s: line gone" % row[0])
    return "\n".join(lines)


def run_sby(job, work, timeout):
    try:
        result = subprocess.run(["sby", "-f", job], cwd=work, capture_output=True, text=True,
                                timeout=timeout)
        text = result.stdout
    except subprocess.TimeoutExpired:
        text = "time-out"
    status = [line for line in text.splitlines() if "DONE (" in line]
    ok = bool(status) and "DONE (PASS" in status[-1]
    return ok, status[-1].strip() if status else text.strip()[-300:]


def run_yosys(job, work, timeout):
    """Passes when yosys exits 0 and its last equivalence count has every
    cell proven."""
    log = os.path.splitext(job)[0] + ".log"
    try:
        result = subprocess.run(["yosys", "-q", "-l", log, "-s", job], cwd=work,
                                capture_output=True, text=True, timeout=timeout)
    except subprocess.TimeoutExpired:
        return False, "time-out"
    text = ""
    if os.path.exists(os.path.join(work, log)):
        with open(os.path.join(work, log), errors="replace") as handle:
            text = handle.read()
    counts = re.findall(r"Of those cells (\d+) are proven and (\d+) are unproven", text)
    if result.returncode != 0 or not counts:
        tail = (result.stderr or result.stdout or text).strip()[-300:]
        return False, "exit %d: %s" % (result.returncode, tail)
    proven, unproven = (int(number) for number in counts[-1])
    status = "%d of %d equivalences proven" % (proven, proven + unproven)
    return proven > 0 and unproven == 0, status


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("ident")
    parser.add_argument("--out", default="build/equiv")
    # The proofs share the cores with the simulations of CI, so each gets about
    # five times its time on an idle machine (the M23 induction takes 11 minutes)
    parser.add_argument("--timeout", type=int, default=3600)
    args = parser.parse_args()

    row = table_row(args.ident)
    folder = os.path.join("dv", "mutants", "equiv", args.ident)
    work = os.path.abspath(os.path.join(args.out, args.ident))
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)

    # Gate copies: the files listed after "gate", with the row applied
    gold, gate = [], []
    target = gold
    with open(os.path.join(folder, "files.txt")) as handle:
        for line in handle:
            line = line.split("#", 1)[0].strip()
            if line == "gate:":
                target = gate
            elif line:
                target.append(line)
    texts = {}
    for path in gate:
        with open(path) as handle:
            texts[path] = handle.read()
    if row[2] not in texts:
        sys.exit("row %s: %s is not among the gate files" % (row[0], row[2]))
    texts[row[2]] = apply_row(texts[row[2]], row)
    names = set()
    for text in texts.values():
        names.update(re.findall(r"^\s*module\s+(\w+)", text, re.M))
    pattern = re.compile(r"\b(%s)\b" % "|".join(sorted(names)))
    for path, text in texts.items():
        with open(os.path.join(work, "gate_" + os.path.basename(path)), "w") as handle:
            handle.write(pattern.sub(r"\1_mutant", text))
    for path in gold:
        shutil.copy(path, os.path.join(work, os.path.basename(path)))
    for name in os.listdir(folder):
        if name.endswith((".sv", ".sby", ".ys", ".txt")) and name != "files.txt":
            shutil.copy(os.path.join(folder, name), work)

    jobs = sorted(name for name in os.listdir(folder) if name.endswith((".sby", ".ys")))
    failed = 0
    for job in jobs:
        if job.endswith(".ys"):
            ok, status = run_yosys(job, work, args.timeout)
        else:
            ok, status = run_sby(job, work, args.timeout)
        failed += 0 if ok else 1
        print("%s %s %s: %s" % (args.ident, job, "PROVED" if ok else "FAILED", status))
    return 1 if failed or not jobs else 0


if __name__ == "__main__":
    sys.exit(main())
