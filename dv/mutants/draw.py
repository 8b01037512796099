#!/usr/bin/env python3
# ============================================================================
# draw.py : draw mutant lines and faults into the mutant table
# ============================================================================
"""Draws RTL lines with shuf from a fixed random source, half of them control
logic, picks each line's fault from a fixed list of operators and appends the
new rows to dv/mutants/mutants.tsv. Existing rows are kept, so later draws
only add rows. With --changed-since REF only the RTL lines added or changed
since the branch left REF are drawn, and each unit's rows name a run of the
feature."""

import argparse
import glob
import os
import re
import subprocess

TABLE = "dv/mutants/mutants.tsv"
NOTE = ("# Deliberate test bugs. Each row is applied to a copy of rtl/, never to the design, "
        "behind a run-time selector where its line allows, and run against the named test.\n")
HEADER = "id\tunit\tfile\tline\tkind\toperator\told\tnew\ttest\n"

# Fixed operator list: name, pattern, replacement
OPERATORS = [
    ("eq_to_ne",     r"==",           "!="),
    ("ne_to_eq",     r"!=",           "=="),
    ("and_to_or",    r"&&",           "||"),
    ("or_to_and",    r"\|\|",         "&&"),
    ("not_dropped",  r"!(?!=)",       ""),
    ("one_to_zero",  r"1'b1",         "1'b0"),
    ("zero_to_one",  r"1'b0",         "1'b1"),
    ("plus_minus",   r" \+ ",         " - "),
    ("minus_plus",   r" - ",          " + "),
    ("lt_to_le",     r" < ",          " <= "),
    ("ge_to_gt",     r" >= ",         " > "),
    ("gt_to_ge",     r" > ",          " >= "),
    ("fill_zero",    r"'1\b",         "'0"),
    ("clear_one",    r"'0\b",         "'1"),
    ("inv_dropped",  r"~",            ""),
    ("bitand_bitor", r"(?<![&])&(?![&])", "|"),
]

CONTROL_WORDS = re.compile(r"\b(if|case|valid|ready|state|count|credit|phase|full|empty|"
                           r"grant|enable|kind|last|sop|ptr|pointer)\b|==|!=|&&|\|\|")
SKIP = re.compile(r"^\s*(//|logic\b|input\b|output\b|localparam\b|parameter\b|module\b|"
                  r"endmodule|import\b|typedef\b|for\s*\(genvar|`|\.)")

# Units and the test run that each unit's rows name
UNITS = {
    "ing":    "ing/random_s1",
    "vbm":    "vbm/random_s1",
    "sched":  "sched/uniform16_s1",
    "xbar":   "xbar/random_s1",
    "egr":    "egr/mixed_s1",
    "csr":    "csr/random_s1",
    "common": "ram/random_s1",
    "link":   "link/mixed_s1",
}
FILE_TESTS = {
    "rtl/sched/mps_rnd.sv": "rnd/seeds_s1",
}

# Runs of priority flow control, for rows drawn from the lines it changed
FEATURE_TESTS = {
    "vbm":   "vbm/pfc_disable_s26",
    "sched": "sched/pfc16_s50",
    "egr":   "egr/pause_terms_mix_s58",
    "csr":   "csr/random_s7",
    "top":   "top/pfc_pause_one",
}


def changed_lines(base):
    """Lines of rtl/ added or changed since HEAD left base, by file."""
    diff = subprocess.run(["git", "diff", "-U0", "%s...HEAD" % base, "--", "rtl/"],
                          capture_output=True, text=True, check=True).stdout
    changed, path = {}, None
    for line in diff.splitlines():
        if line.startswith("+++ "):
            path = line[6:] if line.startswith("+++ b/") else None
            continue
        hunk = re.match(r"@@ -\S+ \+(\d+)(?:,(\d+))? @@", line)
        if hunk and path:
            first, count = int(hunk.group(1)), int(hunk.group(2) or 1)
            changed.setdefault(path, set()).update(range(first, first + count))
    return changed


def candidate_lines(units, changed=None):
    control, other = [], []
    for unit in units:
        for path in sorted(glob.glob("rtl/%s/*.sv" % unit)):
            if path.endswith("_chk.sv"):
                continue
            if changed is not None and path not in changed:
                continue
            with open(path) as handle:
                for number, text in enumerate(handle, 1):
                    if changed is not None and number not in changed[path]:
                        continue
                    code = text.split("//", 1)[0].rstrip()
                    if not code.strip() or SKIP.match(code):
                        continue
                    if not any(re.search(pattern, code) for _, pattern, _ in OPERATORS):
                        continue
                    entry = "%s:%d" % (path, number)
                    (control if CONTROL_WORDS.search(code) else other).append(entry)
    return control, other


def shuf(entries, count, seed):
    source = "build/mutants/random_source_%d" % seed
    os.makedirs(os.path.dirname(source), exist_ok=True)
    with open(source, "wb") as handle:
        handle.write(bytes((seed * 131 + index * 71) % 251 for index in range(1 << 16)))
    result = subprocess.run(["shuf", "-n", str(count), "--random-source=" + source],
                            input="\n".join(entries) + "\n", capture_output=True, text=True,
                            check=True)
    return [line for line in result.stdout.splitlines() if line]


def mutate(code, row_index):
    for offset in range(len(OPERATORS)):
        name, pattern, replacement = OPERATORS[(row_index + offset) % len(OPERATORS)]
        match = re.search(pattern, code)
        if match:
            return name, code[:match.start()] + replacement + code[match.end():]
    return None, None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--units", nargs="+", default=None)
    parser.add_argument("--test", nargs="*", default=[],
                        help="unit=test/run pairs naming the catching run of each unit")
    parser.add_argument("--changed-since", metavar="REF",
                        help="draw only lines added or changed since the branch left REF")
    args = parser.parse_args()

    if args.changed_since:
        changed = changed_lines(args.changed_since)
        units = args.units or list(FEATURE_TESTS)
        defaults = FEATURE_TESTS
    else:
        changed = None
        units = args.units or list(UNITS)
        defaults = UNITS
    tests = dict(defaults)
    tests.update(pair.split("=", 1) for pair in args.test)

    rows = []
    if os.path.exists(TABLE):
        with open(TABLE) as handle:
            rows = [line.rstrip("\n").split("\t") for line in handle
                    if not line.startswith("#")][1:]
    taken = {(row[2], row[3]) for row in rows}

    control, other = candidate_lines(units, changed)
    control = [entry for entry in control if tuple(entry.rsplit(":", 1)) not in taken]
    other = [entry for entry in other if tuple(entry.rsplit(":", 1)) not in taken]
    picks = [(entry, "control") for entry in shuf(control, args.count // 2, args.seed)]
    picks += [(entry, "other") for entry in shuf(other, args.count - args.count // 2, args.seed + 1)]

    next_id = 1 + max([int(row[0][1:]) for row in rows] or [0])
    for entry, kind in picks:
        path, number = entry.rsplit(":", 1)
        with open(path) as handle:
            text = handle.read().splitlines()[int(number) - 1]
        code = text.split("//", 1)[0].rstrip()
        operator, new_code = mutate(code, next_id)
        unit = path.split("/")[1]
        rows.append(["M%02d" % next_id, unit, path, number, kind, operator, code.strip(),
                     new_code.strip(), tests[unit] if changed else FILE_TESTS.get(path, tests[unit])])
        next_id += 1

    with open(TABLE, "w") as handle:
        handle.write(NOTE)
        handle.write(HEADER)
        for row in rows:
            handle.write("\t".join(row) + "\n")


if __name__ == "__main__":
    main()
