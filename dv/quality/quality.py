#!/usr/bin/env python3
# =============================================================================
# quality.py : throughput and matching quality of a scheduler run
# =============================================================================

import argparse
import os
import sys

import numpy as np

try:
    from scipy.optimize import linear_sum_assignment
except ImportError:
    linear_sum_assignment = None

# Targets of the requirements
SERVED_RATIO_MIN = 0.99
OCCUPANCY_GROWTH_MAX = 1.10
WEIGHT_RATIO_MIN = 0.90
TREND_BASE = (10000, 15000)
TREND_TAIL = 5000

# Searchers of each build; the candidate count then tells whether the greedy
# candidate is present
BUILD_SEARCHERS = {4: 2, 8: 2, 16: 4, 32: 4, 64: 8}


def fail(text):
    print(f'quality: {text}')
    sys.exit(1)


def read_header(path):
    with open(path) as handle:
        words = handle.readline().split()
    if not words or words[0] != '#':
        fail(f'{path} has no header line')
    fields = dict(zip(words[1::2], words[2::2]))
    if 'candidates' not in fields:
        fail(f'{path} names no candidate count')
    return (int(fields['ports']), int(fields['slots']), fields['traffic'], float(fields['load']),
            int(fields['candidates']))


def verdict(met):
    return 'met' if met else 'MISSED'


def main():
    parser = argparse.ArgumentParser(description='scheduler quality figures')
    parser.add_argument('run', help='folder written by the quality harness')
    parser.add_argument('--compare', metavar='DIR',
                        help='folder of a second run of the same stimulus, compared line by line')
    args = parser.parse_args()

    compute_path = os.path.join(args.run, 'compute.txt')
    matrix_path = os.path.join(args.run, 'matrices.bin')
    slot_path = os.path.join(args.run, 'slots.txt')
    for path in (compute_path, matrix_path, slot_path):
        if not os.path.exists(path):
            fail(f'missing {path}')
    if linear_sum_assignment is None:
        fail('scipy is not installed (pip install scipy)')

    ports, slots, traffic, load, candidates = read_header(compute_path)
    slot_table = np.loadtxt(slot_path, dtype=np.int64, ndmin=2)
    compute = np.loadtxt(compute_path, dtype=np.int64, ndmin=2)
    matrices = np.fromfile(matrix_path, dtype=np.uint8)
    if slot_table.shape != (slots, 6):
        fail(f'slots.txt holds {slot_table.shape[0]} slots, expected {slots}')
    count = compute.shape[0]
    if count < slots - 1 or compute.shape[1] != 2 + candidates + ports:
        fail(f'compute.txt holds {count} computations for {slots} slots')
    if matrices.size != count * ports * ports:
        fail(f'matrices.bin holds {matrices.size} bytes for {count} computations')
    matrices = matrices.reshape(count, ports, ports)

    # Served over offered
    offered = slot_table[:, 1].sum()
    accepted = slot_table[:, 2].sum()
    served = slot_table[:, 3].sum()
    served_ratio = served / offered if offered else 0.0

    # Occupancy trend
    occupancy = slot_table[:, 5].astype(float)
    base = occupancy[TREND_BASE[0]:TREND_BASE[1]]
    tail = occupancy[-TREND_TAIL:]
    trend_known = slots >= TREND_BASE[1] and base.size > 0
    growth = tail.mean() / base.mean() if trend_known and base.mean() > 0 else float('nan')

    # Chosen weight against maximum-weight matching
    chosen_index = compute[:, 1 + candidates]
    sums = compute[:, 1:1 + candidates]
    if (chosen_index < 0).any() or (chosen_index >= candidates).any():
        fail('compute.txt holds a chosen index outside the candidates')
    chosen_sum = sums[np.arange(count), chosen_index]
    chosen_perm = compute[:, 2 + candidates:]
    rows = np.arange(ports)
    recomputed = matrices[np.arange(count)[:, None], rows[None, :], chosen_perm].astype(np.int64).sum(1)
    inconsistent = int((recomputed != chosen_sum).sum())
    best = np.empty(count, np.int64)
    for k in range(count):
        row, col = linear_sum_assignment(matrices[k], maximize=True)
        best[k] = int(matrices[k][row, col].astype(np.int64).sum())
    weight_ratio = chosen_sum.mean() / best.mean() if best.mean() > 0 else float('nan')

    searchers = BUILD_SEARCHERS.get(ports, candidates - 2)
    if candidates not in (searchers + 2, searchers + 3):
        searchers = candidates - 2
    greedy = candidates == searchers + 3
    print(f'run: {ports} ports, {searchers} searchers, '
          f'{"greedy candidate, " if greedy else ""}{traffic} traffic, load {load:.3f}, '
          f'{slots} slots, {count} computations')
    print(f'{"figure":44s} {"value":>12s} {"target":>12s}  result')
    print(f'{"served / offered cells":44s} {served_ratio:12.4f} {">= " + str(SERVED_RATIO_MIN):>12s}  '
          f'{verdict(served_ratio >= SERVED_RATIO_MIN)}')
    if trend_known:
        print(f'{"occupancy last 5000 / slots 10000-15000":44s} {growth:12.4f} '
              f'{"<= " + str(OCCUPANCY_GROWTH_MAX):>12s}  {verdict(growth <= OCCUPANCY_GROWTH_MAX)}')
    else:
        print(f'{"occupancy last 5000 / slots 10000-15000":44s} {"n/a":>12s} '
              f'{"<= " + str(OCCUPANCY_GROWTH_MAX):>12s}  MISSED (run shorter than 15000 slots)')
    print(f'{"mean chosen / maximum matching weight":44s} {weight_ratio:12.4f} '
          f'{">= " + str(WEIGHT_RATIO_MIN):>12s}  {verdict(weight_ratio >= WEIGHT_RATIO_MIN)}'
          + ('' if traffic == 'diagonal' else ' (target set for diagonal traffic)'))
    print(f'offered {offered} cells, accepted {accepted}, served {served}, '
          f'refused at full buffers {offered - accepted}')
    print(f'mean occupancy: slots 10000-15000 {base.mean() if base.size else float("nan"):.1f}, '
          f'last 5000 {tail.mean():.1f} cells')
    searcher_wins = int(((chosen_index >= 1) & (chosen_index <= searchers)).sum())
    print(f'mean chosen weight {chosen_sum.mean():.1f}, mean maximum weight {best.mean():.1f}')
    print(f'computations won: held {int((chosen_index == 0).sum())}, searchers {searcher_wins}, '
          f'random {int((chosen_index == searchers + 1).sum())}'
          + (f', greedy {int((chosen_index == searchers + 2).sum())}' if greedy else ''))
    # A missed target fails the run. The weight target is set for diagonal
    # traffic only.
    status = 0
    missed = not served_ratio >= SERVED_RATIO_MIN or not (trend_known and growth <= OCCUPANCY_GROWTH_MAX)
    if traffic == 'diagonal' and not weight_ratio >= WEIGHT_RATIO_MIN:
        missed = True
    if missed:
        print('quality: a target is missed')
        status = 1
    if inconsistent:
        print(f'quality: {inconsistent} computations report a chosen sum that differs from the '
              f'dumped matrix')
        status = 1
    if args.compare:
        status |= compare(args.run, args.compare)
    return status


def compare(run, other):
    """First difference of two runs of one stimulus, file by file.

    The harness ends before the result of its last computation appears, so
    the computations are compared over the shorter run, which may lack one.
    """
    status = 0
    lines = {}
    for name in ('compute.txt', 'slots.txt'):
        pair = []
        for folder in (run, other):
            path = os.path.join(folder, name)
            if not os.path.exists(path):
                fail(f'missing {path}')
            with open(path) as handle:
                pair.append([line.split() for line in handle])
        lines[name] = pair
        left, right = pair
        allowed = 1 if name == 'compute.txt' else 0
        if abs(len(left) - len(right)) > allowed:
            print(f'{name}: {len(left)} lines against {len(right)}')
            status = 1
            continue
        for number, (a, b) in enumerate(zip(left, right)):
            if a != b:
                print(f'{name}: first difference on line {number + 1}')
                print(f'  {run}: {" ".join(a[:12])}')
                print(f'  {other}: {" ".join(b[:12])}')
                status = 1
                break
        else:
            print(f'{name}: identical over {min(len(left), len(right))} lines')
    count = min(len(side) for side in lines['compute.txt']) - 1
    ports = int(lines['compute.txt'][0][0][2])
    size = count * ports * ports
    with open(os.path.join(run, 'matrices.bin'), 'rb') as left, \
            open(os.path.join(other, 'matrices.bin'), 'rb') as right:
        same = left.read(size) == right.read(size)
    print(f'matrices.bin: {"identical" if same else "DIFFERENT"} over {count} computations')
    return status | (0 if same else 1)


if __name__ == '__main__':
    sys.exit(main())
