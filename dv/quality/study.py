#!/usr/bin/env python3
# =============================================================================
# study.py : matching quality of scheduler variants in the model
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

# Searcher fields: start matching, pairings in iteration order, iterations per
# slot. Pairing 'lfsr' is the specified draw of the model (a XOR distance from
# the searcher LFSR, 0 read as N - 1). The others draw from a software
# generator seeded with the run seed, so they measure the pairing family, not
# a particular LFSR mapping.
#
# Candidate fields:
#   greedy   (rounds, weights) of the weighted greedy candidate, with a
#            third item 'second' when round 2 requests the second heaviest
#            edge of the row instead of the heaviest free one. Weights
#            'stale' are snapshot k, which the candidate reads in cycles 0 to
#            6 beside the searchers. 'corrected' are the corrected weights of
#            section 8.2, which exist only from cycle 8 and cannot be used
#            before the argmax.
#   merges   pairs merged on the corrected weights as extra candidates:
#            ('held', 'greedy'), ('held', 'random'), ('searchers',) for the
#            best two searchers. Every merge takes the corrected weights and
#            is timed as if it had no latency.
#   final    merge of the argmax winner with the runner-up after the argmax,
#            also without latency
#   union    one more candidate that applies, in every iteration, the
#            improving swaps of all searcher pairings on one shared matching,
#            lower searcher first when two swaps share an input
def variant(name, start='two_back', families=('lfsr',), iterations=3, greedy=None,
            merges=(), final=False, union=False):
    return {'name': name, 'start': start, 'families': families, 'iterations': iterations,
            'greedy': greedy, 'merges': merges, 'final': final, 'union': union}


VARIANTS = (
    variant('C_k-2, XOR, a draw of 0 read as N - 1 (built)'),
    variant('C_k-2, XOR, unbiased distance', families=('xor',)),
    variant('C_k-2, XOR with rotation', families=('xor_rotate',)),
    variant('C_k-2, any pairing', families=('any',)),
    variant('C_k-1, XOR, a draw of 0 read as N - 1', start='one_back'),
    variant('C_k-1, XOR, unbiased distance', start='one_back', families=('xor',)),
    variant('C_k-1, XOR with rotation', start='one_back', families=('xor_rotate',)),
    variant('C_k-1, any pairing', start='one_back', families=('any',)),
    variant('C_k-1, both neighbor pairings, then XOR', start='one_back',
            families=('even_neighbor', 'odd_neighbor', 'xor')),
    variant('C_k-2, XOR, 12 iterations', families=('xor',), iterations=12),
    variant('C_k-1, XOR, 12 iterations', start='one_back', families=('xor',), iterations=12),
    variant('C_k-1, XOR, 48 iterations', start='one_back', families=('xor',), iterations=48),
    variant('Greedy, 1 round, snapshot k (chosen)', greedy=(1, 'stale')),
    variant('Greedy, 2 rounds, heaviest free output', greedy=(2, 'stale')),
    variant('Greedy, 2 rounds, corrected weights', greedy=(2, 'corrected')),
    variant('Merge of held and random', merges=(('held', 'random'),)),
    variant('Merge of the best two searchers', merges=(('searchers',),)),
    variant('Merge of winner and runner-up after argmax', final=True),
    variant('Union of searcher swaps', union=True),
    variant('C_k-2, 4 iterations in cycles 0 to 7', iterations=4),
    variant('C_k-2, 6 one-cycle iterations', iterations=6),
    variant('Greedy 1 round, merge with held', greedy=(1, 'stale'),
            merges=(('held', 'greedy'),)),
    variant('Greedy 2 rounds, merge with held', greedy=(2, 'stale'),
            merges=(('held', 'greedy'),)),
    variant('Greedy 2 rounds and union of swaps', greedy=(2, 'stale'), union=True),
    variant('Greedy, 2 rounds, second choice, snapshot k', greedy=(2, 'stale', 'second')),
    variant('Greedy, 2 rounds, second choice, corrected', greedy=(2, 'corrected', 'second')),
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


def union_search(start, tables, weights):
    """Improving swaps of every searcher pairing on one shared matching."""
    matching = np.asarray(start, np.int64)
    rows = np.arange(len(matching))
    for step in range(len(tables[0])):
        taken = np.zeros(len(matching), bool)
        result = matching.copy()
        for row in tables:
            partner = row[step]
            swapped = matching[partner]
            gain = (weights[rows, swapped] + weights[partner, matching]
                    - weights[rows, matching] - weights[partner, swapped])
            move = (gain > 0) & ~taken & ~taken[partner]
            result = np.where(move, swapped, result)
            taken |= move
        matching = result
    return [int(x) for x in matching]

# =============================================================================
# Greedy candidate and merge
# =============================================================================


def greedy(weights, rounds, second=False):
    """Request-grant rounds on the heaviest edges, then the rank completion.

    With second set, round 2 requests the second heaviest edge of the row,
    taken from the request tree of round 1, when its output is still free.
    Otherwise round 2 requests the heaviest edge among the free outputs.
    """
    if rounds == 1:
        return model.greedy(weights)
    ports = weights.shape[0]
    rows = np.arange(ports)
    output_of = np.full(ports, -1, np.int64)
    taken = np.zeros(ports, bool)
    order = np.lexsort((np.broadcast_to(rows, weights.shape), -weights), axis=1)
    for step in range(rounds):
        free = output_of < 0
        if second and step == 1:
            request = order[:, 1]
            masked = np.where(free[:, None] & ~taken[None, :], weights, 0)
            requesting = (masked[rows, request] > 0)
        else:
            masked = np.where(free[:, None] & ~taken[None, :], weights, 0)
            request = masked.argmax(axis=1)
            requesting = masked[rows, request] > 0
        offer = np.full((ports, ports), -1, np.int64)
        offer[rows[requesting], request[requesting]] = masked[rows[requesting],
                                                              request[requesting]]
        winner = offer.argmax(axis=0)
        granted = offer.max(axis=0) > 0
        output_of[winner[granted]] = rows[granted]
        taken |= granted
    output_of[output_of < 0] = rows[~taken]
    return [int(x) for x in output_of]


def merge(first, second, weights):
    """Each cycle of the union takes the edges of the heavier matching."""
    ports = len(first)
    inverse = [0] * ports
    for i, j in enumerate(second):
        inverse[j] = i
    result = list(first)
    seen = [False] * ports
    for start in range(ports):
        if seen[start]:
            continue
        cycle = []
        i = start
        while not seen[i]:
            seen[i] = True
            cycle.append(i)
            i = inverse[first[i]]
        first_sum = sum(int(weights[i, first[i]]) for i in cycle)
        second_sum = sum(int(weights[i, second[i]]) for i in cycle)
        if second_sum > first_sum:
            for i in cycle:
                result[i] = second[i]
    return result

# =============================================================================
# Model with the variant's candidates
# =============================================================================


def install(spec, seed):
    """Replace the searcher and selection parts of the model in this worker."""
    rng = np.random.default_rng(seed)
    base_searchers = model.Searchers
    base_scheduler = model.SchedulerModel
    iterations = spec['iterations']
    families = spec['families']

    class Searchers(base_searchers):
        def pairings(self):
            rows = np.arange(self.ports)
            probes = [model.Lfsr(model.SEARCH_LENGTH, lfsr.state) for lfsr in self.lfsrs]
            tables = []
            for probe in probes:
                row = []
                for step in range(iterations):
                    family = families[step % len(families)]
                    if family == 'lfsr':
                        probe.step(self.log_ports)
                        row.append(rows ^ ((probe.state & (self.ports - 1)) or self.ports - 1))
                    else:
                        row.append(partner_table(family, self.ports, rng))
                tables.append(row)
            return tables

    class SchedulerModel(base_scheduler):
        def compute(self, slot, next_snapshot):
            if spec['start'] == 'one_back':
                self.start = self.held
            ports = self.ports
            rows = np.arange(ports)
            corrected = self.snapshot.copy()
            corrected_valid = [0] * ports
            corrected_output = [0] * ports
            corrected_weight = [0] * ports
            for i, j in enumerate(self.previous_grants):
                if j is not None:
                    corrected[i, j] = next_snapshot[i, j]
                    corrected_valid[i] = 1
                    corrected_output[i] = j
                    corrected_weight[i] = int(next_snapshot[i, j])

            searched = [model.search(self.start, pairing, self.snapshot)
                        for pairing in self.pairings]
            candidates = [list(self.held)] + searched + [list(self.random_matching)]
            kinds = ['held'] + ['searcher'] * len(searched) + ['random']
            greedy_matching = None
            if spec['greedy']:
                rounds, weights = spec['greedy'][:2]
                greedy_matching = greedy(self.snapshot if weights == 'stale' else corrected,
                                         rounds, 'second' in spec['greedy'])
                candidates.append(greedy_matching)
                kinds.append('greedy')
            if spec['union']:
                candidates.append(union_search(self.start, self.pairings, self.snapshot))
                kinds.append('union')
            sums = [int(corrected[rows, c].sum()) for c in candidates]
            for pair in spec['merges']:
                if pair[0] == 'searchers':
                    order = sorted(range(1, 1 + len(searched)), key=lambda c: (-sums[c], c))
                    first, second = candidates[order[0]], candidates[order[1]]
                else:
                    first = list(self.held)
                    second = greedy_matching if pair[1] == 'greedy' else self.random_matching
                candidates.append(merge(first, second, corrected))
                kinds.append('merge')
            sums = [int(corrected[rows, c].sum()) for c in candidates]
            chosen_index = 0
            for index, total in enumerate(sums):
                if total > sums[chosen_index]:
                    chosen_index = index
            if spec['final']:
                runner = max((c for c in range(len(sums)) if c != chosen_index),
                             key=lambda c: (sums[c], -c))
                candidates.append(merge(candidates[chosen_index], candidates[runner],
                                        corrected))
                kinds.append('merge')
                sums.append(int(corrected[rows, candidates[-1]].sum()))
                if sums[-1] > sums[chosen_index]:
                    chosen_index = len(sums) - 1
            chosen = candidates[chosen_index]
            WINS[kinds[chosen_index]] = WINS.get(kinds[chosen_index], 0) + 1

            fill = self.fill.run(chosen, self.avail(), self.credit, self.config,
                                 self.heads, slot + 1)
            result = {
                'candidates': candidates, 'sums': sums, 'raw_sums': sums,
                'chosen_index': chosen_index, 'chosen': list(chosen),
                'corrected_valid': corrected_valid, 'corrected_output': corrected_output,
                'corrected_weight': corrected_weight, 'grants': fill['grants'],
                'held_zero_credit': False, 'pairings': list(self.pairings), 'fill': fill,
            }
            self.start = self.held
            self.held = list(chosen)
            self.previous_grants = fill['grants']
            self.snapshot = next_snapshot
            return result

    model.Searchers = Searchers
    model.SchedulerModel = SchedulerModel
    model.search = search_partners


WINS = {}

# =============================================================================
# One run
# =============================================================================


def figures(folder, ports):
    """Served over offered, occupancy trend and weight ratio of one run."""
    slot_table = np.loadtxt(os.path.join(folder, 'slots.txt'), dtype=np.int64, ndmin=2)
    offered = slot_table[:, 1].sum()
    served = slot_table[:, 3].sum() / offered if offered else float('nan')
    occupancy = slot_table[:, 5].astype(float)
    base = occupancy[quality.TREND_BASE[0]:quality.TREND_BASE[1]]
    tail = occupancy[-quality.TREND_TAIL:]
    trend = tail.mean() / base.mean() if base.size and base.mean() > 0 else float('nan')

    with open(os.path.join(folder, 'compute.txt')) as handle:
        lines = [line.split() for line in handle if not line.startswith('#')]
    count = len(lines)
    chosen = np.empty(count, np.int64)
    for k, words in enumerate(lines):
        sums = [int(w) for w in words[1:len(words) - ports - 1]]
        chosen[k] = sums[int(words[len(words) - ports - 1])]
    matrices = np.fromfile(os.path.join(folder, 'matrices.bin'), dtype=np.uint8)
    if count < slot_table.shape[0] - 1 or matrices.size != count * ports * ports:
        raise RuntimeError(f'{folder} holds {count} computations')
    matrices = matrices.reshape(count, ports, ports)
    best = np.empty(count, np.int64)
    for k in range(count):
        row, col = linear_sum_assignment(matrices[k], maximize=True)
        best[k] = int(matrices[k][row, col].astype(np.int64).sum())
    return served, trend, chosen.mean() / best.mean()


def run_one(job):
    index, traffic, seed, args = job
    spec = VARIANTS[index]
    folder = os.path.join(args.out, f'v{index + 1:02d}_{traffic}_s{seed}')
    result_path = os.path.join(folder, 'figures.txt')
    if args.reuse and os.path.exists(result_path):
        with open(result_path) as handle:
            words = handle.readline().split()
        wins = dict(zip(words[3::2], (int(x) for x in words[4::2])))
        return index, traffic, seed, (float(words[0]), float(words[1]), float(words[2]), wins)
    install(spec, seed)
    with open(os.devnull, 'w') as sink:
        saved = sys.stdout
        sys.stdout = sink
        try:
            model.main(['--mode', 'quality', '--ports', str(args.ports), '--traffic', traffic,
                        '--load', str(args.load), '--slots', str(args.slots),
                        '--seed', str(seed), '--out', folder])
        finally:
            sys.stdout = saved

    # A model that no longer calls the replaced search would run unchanged
    if SEARCH_CALLS[0] == 0:
        raise RuntimeError('the model never called the study search')
    served, trend, ratio = figures(folder, args.ports)
    os.remove(os.path.join(folder, 'matrices.bin'))
    with open(result_path, 'w') as handle:
        handle.write(f'{served:.6f} {trend:.6f} {ratio:.6f} '
                     + ' '.join(f'{k} {v}' for k, v in sorted(WINS.items())) + '\n')
    return index, traffic, seed, (served, trend, ratio, dict(WINS))

# =============================================================================
# Table
# =============================================================================


def main():
    parser = argparse.ArgumentParser(description='scheduler variants in the model')
    parser.add_argument('--out', default='build/quality_study')
    parser.add_argument('--ports', type=int, default=64)
    parser.add_argument('--load', type=float, default=0.95)
    parser.add_argument('--slots', type=int, default=20000)
    parser.add_argument('--seeds', default='7,1,2', help='comma-separated, first one in full')
    parser.add_argument('--jobs', type=int, default=2)
    parser.add_argument('--rows', default='', help='comma-separated rows from 1, all if empty')
    parser.add_argument('--runs', default='',
                        help='only these runs, as row:d|u:seed, comma-separated; '
                             'the table shows the others that the folder holds')
    parser.add_argument('--reuse', action='store_true',
                        help='take the figures of runs that the output folder already holds')
    args = parser.parse_args()
    if linear_sum_assignment is None:
        print('study: scipy is not installed (pip install scipy)')
        return 1

    seeds = [int(x) for x in args.seeds.split(',') if x]
    picked = [int(x) - 1 for x in args.rows.split(',') if x] or list(range(len(VARIANTS)))
    jobs = [(index, traffic, seed, args) for index in picked for seed in seeds
            for traffic in TRAFFICS]
    if args.runs:
        jobs = []
        for item in args.runs.split(','):
            row, traffic, seed = item.split(':')
            traffic = {'d': 'diagonal', 'u': 'uniform'}.get(traffic, traffic)
            jobs.append((int(row) - 1, traffic, int(seed), args))
    os.makedirs(args.out, exist_ok=True)
    context = multiprocessing.get_context('fork')
    with context.Pool(args.jobs, maxtasksperchild=1) as pool:
        results = pool.map(run_one, jobs, chunksize=1)
    table = {(index, traffic, seed): value for index, traffic, seed, value in results}
    if args.runs:
        args.reuse = True
        for index in picked:
            for seed in seeds:
                for traffic in TRAFFICS:
                    folder = os.path.join(args.out, f'v{index + 1:02d}_{traffic}_s{seed}')
                    if (index, traffic, seed) not in table and \
                            os.path.exists(os.path.join(folder, 'figures.txt')):
                        table[index, traffic, seed] = run_one((index, traffic, seed, args))[3]
    missing = (float('nan'),) * 3 + ({},)

    first = seeds[0]
    print(f'{args.ports} ports, load {args.load}, {args.slots} slots, served / offered, '
          f'occupancy trend, mean chosen / maximum matching weight at seed {first}')
    others = ' '.join(f'{"diag s" + str(s):>8s}' for s in seeds[1:])
    print(f'{"row":4s} {"variant":48s} {"d served":>8s} {"d trend":>8s} {"d ratio":>8s} '
          f'{"u served":>8s} {"u trend":>8s} {"u ratio":>8s} {others}')
    for index in picked:
        cells = []
        for traffic in TRAFFICS:
            served, trend, ratio, _ = table.get((index, traffic, first), missing)
            cells += [f'{served:8.4f}', f'{trend:8.4f}', f'{ratio:8.4f}']
        cells += [f'{table.get((index, "diagonal", s), missing)[2]:8.4f}' for s in seeds[1:]]
        print(f'{index + 1:<4d} {VARIANTS[index]["name"]:48s} {" ".join(cells)}')
    print('every run: row, traffic, seed, served / offered, occupancy trend, weight ratio')
    for index, traffic, seed in sorted(table):
        served, trend, ratio, _ = table[index, traffic, seed]
        print(f'{index + 1:<4d} {traffic:9s} {seed:4d} {served:8.4f} {trend:8.4f} {ratio:8.4f}')
    print('winners at the first seed, diagonal:')
    for index in picked:
        wins = table.get((index, 'diagonal', first), missing)[3]
        print(f'{index + 1:<4d} ' + ' '.join(f'{k} {v}' for k, v in sorted(wins.items())))
    return 0


if __name__ == '__main__':
    sys.exit(main())
