#!/usr/bin/env python3
# =============================================================================
# study.py : matching quality of searcher variants in the model
# =============================================================================

import argparse
import multiprocessing
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, '..', '..', 'model'))
sys.path.insert(0, HERE)
import mps_model as model  # noqa: E402
import quality  # noqa: E402

try:
    from scipy.optimize import linear_sum_assignment
except ImportError:
    linear_sum_assignment = None

# =============================================================================
# Variants
# =============================================================================

# Name, start matching, pairings in iteration order, iterations per slot.
# Pairing 'lfsr' is the specified draw of the model (a XOR distance from the
# searcher LFSR, 0 read as N - 1). The others draw from a software generator
# seeded with the run seed, so they measure the pairing family, not a
# particular LFSR mapping.
VARIANTS = (
    ('C_k-2, XOR, a draw of 0 read as N - 1 (built)', 'two_back', ('lfsr',), 3),
    ('C_k-2, XOR, unbiased distance',                 'two_back', ('xor',), 3),
    ('C_k-2, XOR with rotation',                      'two_back', ('xor_rotate',), 3),
    ('C_k-2, any pairing',                            'two_back', ('any',), 3),
    ('C_k-1, XOR, a draw of 0 read as N - 1',         'one_back', ('lfsr',), 3),
    ('C_k-1, XOR, unbiased distance',                 'one_back', ('xor',), 3),
    ('C_k-1, XOR with rotation',                      'one_back', ('xor_rotate',), 3),
    ('C_k-1, any pairing',                            'one_back', ('any',), 3),
    ('C_k-1, both neighbor pairings, then XOR',       'one_back',
     ('even_neighbor', 'odd_neighbor', 'xor'), 3),
    ('C_k-2, XOR, 12 iterations',                     'two_back', ('xor',), 12),
    ('C_k-1, XOR, 12 iterations',                     'one_back', ('xor',), 12),
    ('C_k-1, XOR, 48 iterations',                     'one_back', ('xor',), 48),
)

TRAFFICS = ('diagonal', 'uniform')

# =============================================================================
# Pairings as partner tables
# =============================================================================


def partner_table(family, ports, rng):
    rows = np.arange(ports)
    if family == 'xor':
        return rows ^ int(rng.integers(1, ports))
    if family == 'xor_rotate':
        offset = int(rng.integers(0, ports))
        distance = int(rng.integers(1, ports))
        return ((((rows + offset) % ports) ^ distance) - offset) % ports
    if family == 'any':
        order = rng.permutation(ports)
        table = np.empty(ports, np.int64)
        table[order[0::2]] = order[1::2]
        table[order[1::2]] = order[0::2]
        return table
    if family == 'even_neighbor':
        return rows ^ 1
    if family == 'odd_neighbor':
        return (((rows + 1) % ports ^ 1) - 1) % ports
    raise ValueError(f'unknown pairing {family}')


SEARCH_CALLS = [0]


def search_partners(start, partners, weights):
    """The specified swap iteration with an arbitrary partner table."""
    SEARCH_CALLS[0] += 1
    matching = np.asarray(start, np.int64)
    rows = np.arange(len(matching))
    for partner in partners:
        swapped = matching[partner]
        gain = (weights[rows, swapped] + weights[partner, matching]
                - weights[rows, matching] - weights[partner, swapped])
        matching = np.where(gain > 0, swapped, matching)
    return [int(x) for x in matching]

# =============================================================================
# One run
# =============================================================================


def install(start, families, iterations, seed):
    """Replace the searcher parts of the model in this worker process."""
    rng = np.random.default_rng(seed)
    base_searchers = model.Searchers
    base_scheduler = model.SchedulerModel

    class Searchers(base_searchers):
        def pairings(self):
            rows = np.arange(self.ports)
            drawn = base_searchers.pairings(self)
            tables = []
            for index in range(self.count):
                row = []
                for step in range(iterations):
                    family = families[step % len(families)]
                    if family == 'lfsr':
                        row.append(rows ^ drawn[index][step])
                    else:
                        row.append(partner_table(family, self.ports, rng))
                tables.append(row)
            return tables

    class SchedulerModel(base_scheduler):
        def compute(self, slot, next_snapshot):
            if start == 'one_back':
                self.start = self.held
            return base_scheduler.compute(self, slot, next_snapshot)

    model.Searchers = Searchers
    model.SchedulerModel = SchedulerModel
    model.search = search_partners


def weight_ratio(folder):
    compute_path = os.path.join(folder, 'compute.txt')
    ports, slots, _, _, candidates = quality.read_header(compute_path)
    compute = np.loadtxt(compute_path, dtype=np.int64, ndmin=2)
    matrices = np.fromfile(os.path.join(folder, 'matrices.bin'), dtype=np.uint8)
    count = compute.shape[0]
    if count < slots - 1 or matrices.size != count * ports * ports:
        raise RuntimeError(f'{folder} holds {count} computations for {slots} slots')
    matrices = matrices.reshape(count, ports, ports)
    chosen = compute[np.arange(count), 1 + compute[:, 1 + candidates]]
    best = np.empty(count, np.int64)
    for k in range(count):
        row, col = linear_sum_assignment(matrices[k], maximize=True)
        best[k] = int(matrices[k][row, col].astype(np.int64).sum())
    return chosen.mean() / best.mean()


def run_one(job):
    index, traffic, args = job
    name, start, families, iterations = VARIANTS[index]
    folder = os.path.join(args.out, f'v{index:02d}_{traffic}')
    install(start, families, iterations, args.seed)
    with open(os.devnull, 'w') as sink:
        saved = sys.stdout
        sys.stdout = sink
        try:
            model.main(['--mode', 'quality', '--ports', str(args.ports), '--traffic', traffic,
                        '--load', str(args.load), '--slots', str(args.slots),
                        '--seed', str(args.seed), '--out', folder])
        finally:
            sys.stdout = saved

    # A model that no longer calls the replaced search would run unchanged
    if SEARCH_CALLS[0] == 0:
        raise RuntimeError('the model never called the study search')
    ratio = weight_ratio(folder)
    os.remove(os.path.join(folder, 'matrices.bin'))
    return index, traffic, ratio

# =============================================================================
# Table
# =============================================================================


def main():
    parser = argparse.ArgumentParser(description='searcher variants in the model')
    parser.add_argument('--out', default='build/quality_study')
    parser.add_argument('--ports', type=int, default=64)
    parser.add_argument('--load', type=float, default=0.95)
    parser.add_argument('--slots', type=int, default=20000)
    parser.add_argument('--seed', type=int, default=7)
    parser.add_argument('--jobs', type=int, default=2)
    parser.add_argument('--rows', default='', help='comma-separated rows from 1, all if empty')
    args = parser.parse_args()
    if linear_sum_assignment is None:
        print('study: scipy is not installed (pip install scipy)')
        return 1

    picked = [int(x) - 1 for x in args.rows.split(',') if x] or list(range(len(VARIANTS)))
    jobs = [(index, traffic, args) for index in picked for traffic in TRAFFICS]
    os.makedirs(args.out, exist_ok=True)
    context = multiprocessing.get_context('fork')
    with context.Pool(args.jobs, maxtasksperchild=1) as pool:
        results = pool.map(run_one, jobs, chunksize=1)

    ratios = {(index, traffic): ratio for index, traffic, ratio in results}
    print(f'{args.ports} ports, load {args.load}, {args.slots} slots, seed {args.seed}, '
          f'mean chosen / maximum matching weight')
    print(f'{"row":4s} {"variant":48s} {"diagonal":>9s} {"uniform":>9s}')
    for index in picked:
        figures = ' '.join(f'{ratios[index, traffic]:9.4f}' for traffic in TRAFFICS)
        print(f'{index + 1:<4d} {VARIANTS[index][0]:48s} {figures}')
    return 0


if __name__ == '__main__':
    sys.exit(main())
