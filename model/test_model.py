#!/usr/bin/env python3
# =============================================================================
# test_model.py : self-test of the reference model
# =============================================================================

import itertools
import math
import os
import random
import sys
import tempfile

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import mps_model as model  # noqa: E402

# =============================================================================
# LFSRs
# =============================================================================


def test_lfsr_period_small_lengths():
    for length in (3, 5, 7, 11, 13, 17, 19):
        lfsr = model.Lfsr(length, 1)
        start = lfsr.state
        period = 0
        while True:
            lfsr.step()
            period += 1
            if lfsr.state == start:
                break
            assert period < (1 << length)
        assert period == (1 << length) - 1, (length, period)


def _is_probable_prime(n):
    if n < 2:
        return False
    for p in (2, 3, 5, 7, 11, 13, 17, 19, 23, 29, 31, 37):
        if n % p == 0:
            return n == p
    d, r = n - 1, 0
    while d % 2 == 0:
        d //= 2
        r += 1
    for a in (2, 3, 5, 7, 11, 13, 17, 19, 23, 29, 31, 37):
        x = pow(a, d, n)
        if x in (1, n - 1):
            continue
        for _ in range(r - 1):
            x = x * x % n
            if x == n - 1:
                break
        else:
            return False
    return True


def _pollard_rho(n):
    if n % 2 == 0:
        return 2
    rng = random.Random(n)
    while True:
        c = rng.randrange(1, n)
        x = y = rng.randrange(2, n)
        d = 1
        while d == 1:
            x = (x * x + c) % n
            y = (y * y + c) % n
            y = (y * y + c) % n
            d = math.gcd(abs(x - y), n)
        if d != n:
            return d


def _prime_factors(n):
    if n == 1:
        return set()
    if _is_probable_prime(n):
        return {n}
    d = _pollard_rho(n)
    return _prime_factors(d) | _prime_factors(n // d)


def _polymulmod(a, b, poly, degree):
    result = 0
    while b:
        if b & 1:
            result ^= a
        b >>= 1
        a <<= 1
        if (a >> degree) & 1:
            a ^= poly
    return result


def _polypowmod(exponent, poly, degree):
    result, base = 1, 2
    while exponent:
        if exponent & 1:
            result = _polymulmod(result, base, poly, degree)
        base = _polymulmod(base, base, poly, degree)
        exponent >>= 1
    return result


def test_every_tap_set_is_primitive():
    # s[t-1] feedback gives the recurrence a(n) = sum a(n - t), so the
    # characteristic polynomial is 1 + sum x^t (primitive iff its reciprocal is)
    for length, taps in model.LFSR_TAPS.items():
        poly = 1
        for tap in taps:
            poly |= 1 << tap
        order = (1 << length) - 1
        assert _polypowmod(order, poly, length) == 1, length
        for factor in _prime_factors(order):
            assert _polypowmod(order // factor, poly, length) != 1, (length, factor)


def test_stage_lengths_are_first_primes_above_half():
    for ports, lengths in model.STAGE_LENGTHS.items():
        n = ports.bit_length() - 1
        primes = [p for p in range(ports // 2 + 1, 200) if _is_probable_prime(p)]
        assert list(lengths) == primes[:2 * n - 1]
        assert all(length in model.LFSR_TAPS for length in lengths)


def test_seed_state_rule():
    # u = 0 makes the low bits zero, so bit 0 is forced
    seed = (model.GOLDEN * 1) & model.MASK32
    assert model.seed_state(11, seed, 0) == 1
    assert model.seed_state(37, 0x12345678, 0) == \
        ((0x12345678 ^ model.GOLDEN) | ((0x12345678 ^ model.GOLDEN) << 32)) & ((1 << 37) - 1)
    u = 0x2545F491 ^ ((model.GOLDEN * 3) & model.MASK32)
    assert model.seed_state(79, 0x2545F491, 2) == ((u << 64) | (u << 32) | u) & ((1 << 79) - 1)


def test_lfsr_step_rule():
    lfsr = model.Lfsr(5, 0b10110)
    # f = s[4] ^ s[2] = 1 ^ 1 = 0
    lfsr.step()
    assert lfsr.state == 0b01100
    lfsr.step()
    # f = s[4] ^ s[2] = 0 ^ 1 = 1
    assert lfsr.state == 0b11001

# =============================================================================
# Benes network
# =============================================================================


def test_benes_is_permutation_and_identity():
    for log_ports in (2, 3, 4, 6):
        ports = 1 << log_ports
        assert model.benes_matching([0] * (2 * log_ports - 1), log_ports) == list(range(ports))
        rng = random.Random(log_ports)
        for _ in range(50):
            controls = [rng.getrandbits(ports // 2) for _ in range(2 * log_ports - 1)]
            assert sorted(model.benes_matching(controls, log_ports)) == list(range(ports))


def test_benes_single_switch():
    # Stage 0 works on bit 0: switch 1 pairs positions 2 and 3
    assert model.benes_matching([0b10, 0, 0], 2) == [0, 1, 3, 2]
    # Stage 1 works on bit 1: switch 0 pairs positions 0 and 2
    assert model.benes_matching([0, 0b01, 0], 2) == [2, 1, 0, 3]


def test_benes_reaches_all_permutations_at_four_ports():
    seen = set()
    for seed in (0x2545F491, 0x00000001):
        candidate = model.RandomCandidate(4, seed)
        for _ in range(7 * 31 * 127 + 1):
            seen.add(tuple(candidate.matching()))
            candidate.advance()
    assert len(seen) == 24
    assert set(itertools.permutations(range(4))) == seen

# =============================================================================
# Weight function
# =============================================================================


def test_compress_table_points():
    points = {0: 0, 1: 1, 63: 63, 64: 64, 65: 64, 66: 65, 191: 127, 192: 128,
              195: 128, 196: 129, 447: 191, 448: 192, 455: 192, 456: 193,
              959: 255, 960: 255, 65535: 255}
    for value, expected in points.items():
        assert model.compress(value) == expected, value
    values = np.arange(0, 4096)
    array = model.compress_array(values)
    assert all(int(array[v]) == model.compress(int(v)) for v in values)
    assert (np.diff(array) >= 0).all()


def _config(ports, **changes):
    config = dict(model.RESET_CONFIG)
    config['in_en'] = (1 << ports) - 1
    config['out_en'] = (1 << ports) - 1
    config.update(changes)
    return config


def test_weight_modes_and_zero_rules():
    ports = 4
    avail = np.array([[0, 1, 63, 64], [200, 960, 5, 5], [1, 1, 1, 1], [2, 2, 2, 2]])
    ts = np.zeros((4, 4), np.int64)
    credit = np.array([64, 64, 1, 0])
    config = _config(ports, age_threshold=10, age_boost=0x40)
    w = model.edge_weights(avail, ts, credit, config, 5)
    assert list(w[0]) == [0, 1, 63, 0]
    assert list(w[1]) == [130, 255, 5, 0]
    w = model.edge_weights(avail, ts, credit, config, 10)
    assert list(w[0]) == [0, 65, 127, 0]
    assert list(w[1]) == [194, 255, 69, 0]
    config = _config(ports, in_en=0b1101, out_en=0b1011)
    w = model.edge_weights(avail, ts, credit, config, 0)
    assert (w[1] == 0).all() and (w[:, 2] == 0).all()
    # Age mode: 1 + C(age), with the age taken modulo 2^16
    config = _config(ports, weight_mode=1)
    ts = np.full((4, 4), 65530, np.int64)
    w = model.edge_weights(avail, ts, credit, config, 3)
    assert w[2, 0] == 10 and w[0, 0] == 0 and w[3, 3] == 0
    ts = np.zeros((4, 4), np.int64)
    w = model.edge_weights(avail, ts, credit, config, 2000)
    assert w[2, 1] == 255

def test_age_saturates_until_head_changes():
    ports = 4
    age_mode = _config(ports, weight_mode=1)
    queue_mode = _config(ports, age_threshold=0xFFFF, age_boost=0x40)
    sched = model.SchedulerModel(ports, age_mode)
    none = [None] * ports
    enq = {0: [(0, 0), None, None, None], 100: [None, (1, 106), None, None],
           66000: [(0, 0), None, None, None], 65642: [None, (1, 106), None, None]}
    grants = {66005: [0, None, None, None], 110: [None, 1, None, None]}
    deq = {66006: [(0, False, 66000 % model.TS_MOD), None, None, None],
           111: [None, (1, False, 106), None, None]}
    seen = {}
    for slot in range(66100):
        w = sched.ledger_update(slot, enq.get(slot, none), deq.get(slot, none),
                                grants.get(slot, none), np.zeros(ports, np.int64), age_mode)
        q = model.edge_weights(sched.occ - sched.gif, sched.ts, sched.credit, queue_mode,
                               slot % model.TS_MOD, sched.age_saturated)
        seen[slot] = (int(w[0, 0]), int(q[0, 0]), int(w[1, 1]), int(q[1, 1]))
    # Edge (0, 0): boost only at 65,535, then held past the wrap and a same-ts enqueue
    assert seen[65534][:2] == (255, 1)
    assert seen[65535][:2] == (255, 65)
    assert seen[65536][:2] == (255, 65)
    assert seen[66000][:2] == (255, 66) and seen[66004][:2] == (255, 66)
    # A new head timestamp ends the saturation: age 6 gives 1 + 6
    assert seen[66006][:2] == (7, 1)
    # Edge (1, 1): saturated at slot 105, cleared when its one cell is granted,
    # so a cell that arrives with the old timestamp value starts at age 0
    assert seen[104][2:] == (255, 1)
    assert seen[105][2:] == (255, 65)
    assert seen[111][2:] == (0, 0)
    assert seen[65642][2:] == (1, 1)


def _ledger_slots(sched, slots, config, enq=None, deq=None, grants=None, flush=None):
    """Ledger updates of slots 0 to slots - 1 with per-slot event rows, and
    the weights under each."""
    none = [None] * sched.ports
    returns = np.zeros(sched.ports, np.int64)
    weights = {}
    for slot in range(slots):
        weights[slot] = sched.ledger_update(
            slot, (enq or {}).get(slot, none), (deq or {}).get(slot, none),
            (grants or {}).get(slot, none), returns, config, (flush or {}).get(slot, none))
    return weights


def test_flush_with_two_grants_in_flight():
    ports = 4
    config = _config(ports)
    sched = model.SchedulerModel(ports, config)
    cell = [None, (1, 0), None, None]
    # Three cells on edge (1, 1), two granted, then flushed with both grants
    # out: avail is held at 0 until the two null dequeues have arrived
    enq = {0: cell, 1: cell, 2: cell, 8: cell, 9: cell}
    grants = {3: [None, 1, None, None], 4: [None, 1, None, None]}
    flush = {4: [None, 1, None, None]}
    null = [None, (1, True, 0), None, None]
    deq = {8: null, 10: null}
    seen = {}
    for slot in range(12):
        w = sched.ledger_update(slot, enq.get(slot, [None] * 4), deq.get(slot, [None] * 4),
                                grants.get(slot, [None] * 4), np.zeros(4, np.int64), config,
                                flush.get(slot, [None] * 4))
        seen[slot] = (int(sched.occ[1, 1]), int(sched.gif[1, 1]), int(w[1, 1]))
    assert seen[3] == (3, 1, 2)
    assert seen[4] == (0, 2, 0)
    # One enqueue and one null dequeue: occ 1 below gif 1 still weighs 0
    assert seen[8] == (1, 1, 0)
    assert seen[9] == (2, 1, 1)
    assert seen[10] == (2, 0, 2)
    assert (sched.avail() >= 0).all()


def test_flush_after_dequeue_and_enqueue_of_its_slot():
    ports = 4
    config = _config(ports)
    sched = model.SchedulerModel(ports, config)
    enq = {0: [None, None, (2, 0), (1, 0)], 1: [None, None, (2, 0), None],
           2: [None, None, (3, 2), None],
           4: [None, None, (2, 0), (1, 0)], 6: [None, None, (2, 6), None]}
    grants = {3: [None, None, 2, None]}
    deq = {4: [None, None, (2, False, 1), None]}
    flush = {4: [None, None, 2, 1]}
    weights = _ledger_slots(sched, 5, config, enq, deq, grants, flush)
    assert weights[3][2, 2] == 1 and weights[3][2, 3] == 1
    # The flush acts last, so the enqueue of its slot does not survive it
    assert sched.occ[2, 2] == 0 and sched.gif[2, 2] == 0 and weights[4][2, 2] == 0
    assert sched.occ[3, 1] == 0 and weights[4][3, 1] == 0
    assert sched.occ[2, 3] == 1 and weights[4][2, 3] == 1
    none = [None] * ports
    sched.ledger_update(5, none, none, none, np.zeros(4, np.int64), config, none)
    w = sched.ledger_update(6, enq[6], none, none, np.zeros(4, np.int64), config, none)
    assert sched.occ[2, 2] == 1 and w[2, 2] == 1 and sched.ts[2, 2] == 6

# =============================================================================
# Argmax, corrections and fill
# =============================================================================


def test_argmax_tie_keeps_held_and_fill_rules():
    ports = 4
    sched = model.SchedulerModel(ports, _config(ports))
    sched.occ[:] = 1
    sched.occ[2, 2] = 0
    sched.credit[3] = 0
    config = _config(ports, in_en=0b1110)
    weights = sched.ledger_update(0, [None] * 4, [None] * 4, [None] * 4,
                                  np.zeros(4, np.int64), config)
    sched.snapshot = np.ones((4, 4), np.int64)
    sched.random_matching = [1, 0, 3, 2]
    result = sched.compute(0, weights)
    assert result['sums'] == [4, 4] and result['chosen_index'] == 0
    # Identity: input 0 disabled, edge (2, 2) empty, output 3 without credit.
    # Inputs 2 and 3 are free and take outputs 0 and 2 in the round.
    assert result['grants'] == [None, 1, 0, 2]
    assert result['fill']['kind'] == [0, 1, 1, 1]


def test_corrected_weights_replace_granted_edges():
    ports = 4
    sched = model.SchedulerModel(ports, _config(ports))
    sched.config = _config(ports)
    sched.snapshot = np.ones((4, 4), np.int64)
    sched.previous_grants = [0, 1, 2, 3]
    sched.held = [0, 1, 2, 3]
    sched.random_matching = [1, 2, 3, 0]
    sched.occ[:] = 1
    next_snapshot = np.ones((4, 4), np.int64)
    np.fill_diagonal(next_snapshot, 0)
    result = sched.compute(5, next_snapshot)
    assert result['raw_sums'] == [4, 4]
    assert result['sums'] == [0, 4] and result['chosen_index'] == 1
    assert result['corrected_valid'] == [1, 1, 1, 1]
    assert result['corrected_weight'] == [0, 0, 0, 0]

# =============================================================================
# Greedy candidate
# =============================================================================


def test_greedy_hand_worked_ties():
    weights = np.array([[5, 5, 0, 0],
                        [5, 0, 0, 0],
                        [0, 3, 3, 0],
                        [0, 0, 7, 0]])
    # Requests: 0 -> 0 (tie with 1, lower output), 1 -> 0, 2 -> 1, 3 -> 2.
    # Output 0 grants input 0 (tie with input 1, lower input). Input 1 and
    # output 3 are left and meet in the completion.
    assert model.greedy(weights) == [0, 3, 1, 2]


def test_greedy_completion_in_index_order():
    weights = np.zeros((6, 6), np.int64)
    weights[4, 1] = 9
    weights[2, 1] = 9
    weights[5, 5] = 1
    # Output 1 grants input 2; inputs 0, 1, 3, 4 take outputs 0, 2, 3, 4
    assert model.greedy(weights) == [0, 2, 1, 3, 4, 5]


def _greedy_by_loops(weights):
    ports = len(weights)
    request = {}
    for i in range(ports):
        best = max(range(ports), key=lambda j: (weights[i][j], -j))
        if weights[i][best] > 0:
            request[i] = best
    matched = {}
    for j in range(ports):
        asking = [i for i in request if request[i] == j]
        if asking:
            matched[max(asking, key=lambda i: (weights[i][j], -i))] = j
    left_outputs = [j for j in range(ports) if j not in matched.values()]
    left_inputs = [i for i in range(ports) if i not in matched]
    matched.update(zip(left_inputs, left_outputs))
    return [matched[i] for i in range(ports)]


def test_greedy_matches_a_plain_implementation():
    rng = np.random.default_rng(11)
    for trial in range(300):
        ports = (4, 8, 16)[trial % 3]
        sparse = rng.random((ports, ports)) < 0.4
        weights = rng.integers(0, 1 + trial % 5, (ports, ports)) * sparse
        assert model.greedy(weights) == _greedy_by_loops(weights.tolist()), trial


def test_greedy_empty_snapshot_is_identity():
    assert model.greedy(np.zeros((16, 16), np.int64)) == list(range(16))


def test_greedy_never_takes_a_zero_edge_in_the_round():
    ports = 4
    sched = model.SchedulerModel(ports, _config(ports))
    sched.occ[:] = 3
    sched.credit[1] = 0
    config = _config(ports, in_en=0b1011, out_en=0b0111)
    weights = sched.ledger_update(0, [None] * 4, [None] * 4, [None] * 4,
                                  np.zeros(4, np.int64), config)
    assert (weights[2] == 0).all() and (weights[:, 1] == 0).all() and (weights[:, 3] == 0).all()
    # Inputs 0, 1 and 3 all request output 0 and input 0 wins the tie.
    # Input 1 meets output 1 and input 2 output 2 in the completion, input 3 output 3.
    assert model.greedy(weights) == [0, 1, 2, 3]
    weights[3, 2] = 4
    assert model.greedy(weights) == [0, 1, 3, 2]


def test_greedy_reads_snapshot_and_is_scored_corrected():
    ports = 4
    sched = model.SchedulerModel(ports, _config(ports), searchers=1)
    assert sched.greedy
    sched.config = _config(ports)
    sched.occ[:] = 1
    sched.snapshot = np.array([[1, 9, 0, 0], [0, 1, 0, 0], [0, 0, 1, 0], [0, 0, 0, 1]])
    sched.previous_grants = [1, None, None, None]
    next_snapshot = np.zeros((4, 4), np.int64)
    result = sched.compute(3, next_snapshot)
    # Greedy works on snapshot k and keeps edge (0, 1); the corrected weight
    # of that granted edge is 0 under snapshot k + 1
    assert result['candidates'][3] == [1, 0, 2, 3]
    assert result['sums'][3] == 2 and result['sums'][0] == 4
    assert result['chosen_index'] == 0


def test_greedy_tie_with_held_keeps_held():
    ports = 4
    sched = model.SchedulerModel(ports, _config(ports), searchers=1)
    sched.config = _config(ports)
    sched.occ[:] = 1
    sched.snapshot = np.array([[2, 2, 0, 0], [2, 2, 0, 0], [0, 0, 2, 2], [0, 0, 2, 2]])
    sched.held = [1, 0, 3, 2]
    sched.random_matching = [3, 2, 1, 0]
    result = sched.compute(4, sched.snapshot.copy())
    assert result['candidates'][3] == [0, 1, 2, 3]
    assert result['sums'][0] == result['sums'][3] == 8
    assert result['chosen_index'] == 0 and result['chosen'] == [1, 0, 3, 2]


def test_greedy_candidate_after_reset_and_its_index():
    run = _scheduler_records(['--mode', 'sched', '--ports', '16', '--traffic', 'diagonal',
                              '--load', '0.95', '--slots', '200', '--seed', '4'])
    records = run['records']
    assert run['candidates'] == 7 and run['stats']['greedy'] == 1
    # Computation 0 sees the zero snapshot 0: the identity, and the held matching wins
    first = records[0]['result']
    assert first['candidates'][6] == list(range(16)) and first['chosen_index'] == 0
    wins = 0
    for k, record in enumerate(records):
        result = record['result']
        assert result['candidates'][6] == model.greedy(record['snapshot'])
        wins += result['chosen_index'] == 6
        # A chosen greedy candidate is the start of the searchers two computations on
        if k >= 2 and records[k - 2]['result']['chosen_index'] == 6:
            start = records[k - 2]['result']['candidates'][6]
            for index in range(1, 5):
                assert result['candidates'][index] == model.search(
                    start, result['pairings'][index - 1], record['snapshot'])
    # The statistics also count the computations of the three slots after the run
    assert wins > 0 and run['stats']['chosen_greedy'] >= wins
    plain = _scheduler_records(['--mode', 'sched', '--ports', '16', '--traffic', 'diagonal',
                                '--load', '0.95', '--slots', '20', '--seed', '4',
                                '--greedy', '0'])
    assert plain['candidates'] == 6
    assert all(len(r['result']['candidates']) == 6 for r in plain['records'])

# =============================================================================
# Fill: residuals, release, reservations, round and multicast fanout
# =============================================================================


def _head(fanout, slot=0, cls=0):
    return {'fanout': fanout, 'slot': slot, 'cls': cls}


def _by_class(heads):
    """Per-class head lists from one head or None per input, each head in
    the class that it names."""
    rows = [[None] * model.NUM_CLASSES for _ in heads]
    for i, head in enumerate(heads):
        if head is not None:
            rows[i][head['cls']] = head
    return rows


def _fill_run(fill, chosen, avail, heads, credit=(64, 64, 64, 64), slot_count=1, blocked=None,
              **config):
    changes = {'mc_age_threshold': 0x400}
    changes.update(config)
    if heads and not isinstance(heads[0], list):
        heads = _by_class(heads)
    return fill.run(chosen, np.array(avail), np.array(credit), _config(4, **changes),
                    heads, slot_count, blocked)


def test_fill_release_and_dropped_outputs():
    fill = model.Fill(4)
    avail = [[1, 0, 0, 0], [0, 1, 0, 0], [0, 0, 0, 0], [0, 0, 0, 0]]
    heads = [None, _head(0b0100), None, None]
    # Output 2 disabled empties the residual of input 1, which is released
    # and loses its open edge (1, 1)
    result = _fill_run(fill, [0, 1, 2, 3], avail, heads, out_en=0b1011)
    assert result['kind'] == [1, 3, 0, 0]
    assert result['grants'] == [0, None, None, None]
    assert result['copies'] == [0, 0, 0, 0] and not fill.loaded[1, 0]
    # A release of a disabled input is not given
    fill = model.Fill(4)
    result = _fill_run(fill, [0, 1, 2, 3], avail, heads, out_en=0b1011, in_en=0b1101)
    assert result['kind'] == [1, 0, 0, 0]
    # An output dropped from a residual stays dropped once enabled again
    fill = model.Fill(4)
    heads = [None, _head(0b0110), None, None]
    result = _fill_run(fill, [0, 1, 2, 3], np.zeros((4, 4), int), heads,
                       credit=(64, 0, 64, 64), out_en=0b1011)
    assert result['kind'] == [0, 0, 0, 0] and list(fill.residual[1, 0]) == [0, 1, 0, 0]
    result = _fill_run(fill, [0, 1, 2, 3], np.zeros((4, 4), int), heads)
    assert result['kind'] == [0, 2, 0, 0] and result['copies'] == [0, 0b0010, 0, 0]
    assert result['free'] == [0, 1, 0, 0] and not fill.loaded[1, 0]


def test_fill_inactive_input_residual_cleared_and_reloaded():
    fill = model.Fill(4)
    avail = np.zeros((4, 4), int)
    heads = [None, _head(0b1101), None, _head(0b0011)]
    # Only output 2 has credit: input 1 sends one copy and keeps {0, 3}
    result = _fill_run(fill, [0, 1, 2, 3], avail, heads, credit=(0, 0, 64, 0))
    assert result['copies'][1] == 0b0100 and result['free'][1] == 0
    assert list(fill.residual[1, 0]) == [True, False, False, True] and fill.loaded[1, 0]
    assert fill.loaded[3, 0] and list(fill.residual[3, 0]) == [True, True, False, False]
    # Input 1 inactive: nothing granted, residual and loaded flag cleared,
    # input 3 untouched
    result = _fill_run(fill, [0, 1, 2, 3], avail, heads, credit=(0, 0, 64, 0), in_en=0b1101)
    assert result['kind'][1] == model.GRANT_NONE
    assert not fill.residual[1].any() and not fill.loaded[1, 0]
    assert fill.loaded[3, 0] and list(fill.residual[3, 0]) == [True, True, False, False]
    result = _fill_run(fill, [0, 1, 2, 3], avail, heads, in_en=0b1101)
    assert result['kind'][1] == model.GRANT_NONE and not fill.loaded[1, 0]
    # Enabled again, the head is loaded afresh with its whole fanout
    result = _fill_run(fill, [0, 1, 2, 3], avail, heads)
    assert result['kind'][1] == model.GRANT_MULTICAST
    assert result['copies'][1] == 0b1101 and result['free'][1] == 1
    assert not fill.loaded[1, 0]


def test_fill_aged_head_takes_reserved_outputs():
    fill = model.Fill(4)
    fill.mcast_pointer[3] = 3
    avail = np.ones((4, 4), int)
    # Input 0 is aged (age 20 against 10) and reserves outputs 1 and 3 that
    # the identity gives to inputs 1 and 3. Input 3 holds output 3 as well but
    # is younger and comes first in the order of m(3).
    heads = [_head(0b1010, slot=1), None, None, _head(0b1000, slot=15)]
    result = _fill_run(fill, [0, 1, 2, 3], avail, heads, slot_count=21, mc_age_threshold=10)
    assert result['aged'] == 1 and result['reserved'] == 2 and result['stolen'] == 2
    # Inputs 1 and 3 lose their edges, only output 0 is free and g(0) = 0
    # gives it to input 1
    assert result['grants'] == [None, 0, 2, None]
    assert result['kind'] == [2, 1, 1, 0]
    assert result['copies'] == [0b1010, 0, 0, 0] and result['free'] == [1, 0, 0, 0]
    assert list(fill.mcast_pointer) == [0, 1, 0, 1]
    assert list(fill.grant_pointer) == [2, 0, 0, 0]
    assert list(fill.accept_pointer) == [0, 1, 0, 0]
    assert list(fill.residual[3, 0]) == [0, 0, 0, 1] and fill.loaded[3, 0]


def test_fill_head_without_credit_is_not_nominated():
    fill = model.Fill(4)
    avail = np.eye(4, dtype=int)
    heads = [_head(0b0110), None, None, None]
    # No credit at outputs 1 and 2: the aged head is passed over, reserves
    # nothing and input 0 keeps its unicast edge
    result = _fill_run(fill, [0, 1, 2, 3], avail, heads, credit=(64, 0, 0, 64),
                       slot_count=50, mc_age_threshold=10)
    assert result['aged'] == 0 and result['reserved'] == 0 and result['passed_over'] == 1
    assert result['nominated'] == [None] * 4
    assert result['grants'] == [0, None, None, 3]
    assert result['kind'] == [1, 0, 0, 1]
    assert fill.loaded[0, 0] and list(fill.residual[0, 0]) == [0, 1, 1, 0]
    # One credit at output 2 makes it nominated and aged, so it reserves
    # output 2 and drops its edge
    fill = model.Fill(4)
    result = _fill_run(fill, [0, 1, 2, 3], avail, heads, credit=(64, 0, 1, 64),
                       slot_count=50, mc_age_threshold=10)
    assert result['nominated'] == [0, None, None, None] and result['aged'] == 1
    assert result['kind'] == [2, 0, 0, 1] and result['copies'][0] == 0b0100
    assert result['free'] == [0, 0, 0, 0] and list(fill.residual[0, 0]) == [0, 1, 0, 0]


def test_fill_head_age_saturates():
    fill = model.Fill(4)
    heads = [_head(0b0010, slot=0), None, None, None]
    avail = np.eye(4, dtype=int)
    # 65,541 slots wrap to 5 modulo 2^16 but the age is held at 65,535
    result = _fill_run(fill, [0, 1, 2, 3], avail, heads, slot_count=65541,
                       mc_age_threshold=0xFFFF)
    assert result['aged'] == 1 and result['kind'] == [2, 0, 1, 1]
    fill = model.Fill(4)
    result = _fill_run(fill, [0, 1, 2, 3], avail, heads, slot_count=65534,
                       mc_age_threshold=0xFFFF)
    assert result['aged'] == 0 and result['kind'] == [1, 1, 1, 1]


def test_fill_held_head_age_cleared_by_input_flush():
    avail = np.eye(4, dtype=int)
    old_head = [_head(0b0010, slot=0), None, None, None]
    new_head = [_head(0b0010, slot=65600), None, None, None]
    for disabled in (False, True):
        fill = model.Fill(4)
        # Output 1 without credit keeps the head waiting, not nominated, but
        # its age is taken and held at the limit
        result = _fill_run(fill, [0, 1, 2, 3], avail, old_head, credit=(64, 0, 64, 64),
                           slot_count=65535, mc_age_threshold=0x20)
        assert result['aged'] == 0 and result['passed_over'] == 1 and fill.age_held[0, 0]
        result = _fill_run(fill, [0, 1, 2, 3], avail, old_head, credit=(64, 0, 64, 64),
                           slot_count=65540, mc_age_threshold=0x20)
        assert result['aged'] == 0 and fill.age_held[0, 0]
        if not disabled:
            # With credit back the head is aged by its held age, though
            # (T - ts) mod 2^16 is 5, and leaves with free
            result = _fill_run(fill, [0, 1, 2, 3], avail, old_head, slot_count=65541,
                               mc_age_threshold=0x20)
            assert result['aged'] == 1 and result['kind'] == [2, 0, 1, 1]
            assert result['copies'][0] == 0b0010 and result['free'][0] == 1
            assert not fill.age_held[0, 0] and not fill.loaded[0, 0]
            continue
        # The flush of the disabled input takes the head and its held age
        result = _fill_run(fill, [0, 1, 2, 3], avail, [None] * 4, slot_count=65541,
                           in_en=0b1110, mc_age_threshold=0x20)
        assert result['kind'][0] == model.GRANT_NONE and not fill.age_held[0, 0]
        # The first head after the enable is aged only at its own threshold
        for slot_count, aged in ((65601, 0), (65631, 0), (65632, 1)):
            result = _fill_run(fill, [0, 1, 2, 3], avail, new_head,
                               slot_count=slot_count, mc_age_threshold=0x20)
            assert result['aged'] == aged, (slot_count, result['aged'])
            assert not fill.age_held[0, 0]


def test_fill_round_grant_and_pointers():
    fill = model.Fill(4)
    fill.grant_pointer[1] = 2
    avail = [[0, 1, 1, 0], [1, 0, 1, 0], [0, 0, 1, 0], [0, 1, 0, 0]]
    # Input 2 keeps (2, 2). Output 1 has requests from inputs 0 and 3 and
    # g(1) = 2 grants input 3. Output 0 grants input 1.
    result = _fill_run(fill, [0, 1, 2, 3], avail, [None] * 4)
    assert result['grants'] == [None, 0, 2, 1] and result['round'] == 2
    assert list(fill.grant_pointer) == [2, 0, 0, 0]
    assert list(fill.accept_pointer) == [0, 1, 0, 2]
    # Input 0 is granted outputs 1 and 3 and a(0) = 2 accepts output 3. The
    # grant of output 1 is not accepted, so g(1) stays.
    fill = model.Fill(4)
    fill.accept_pointer[0] = 2
    fill.grant_pointer[1] = 3
    avail = [[0, 1, 0, 1], [0, 0, 0, 0], [0, 0, 1, 0], [0, 0, 0, 0]]
    result = _fill_run(fill, [0, 1, 2, 3], avail, [None] * 4)
    assert result['grants'] == [3, None, 2, None]
    assert list(fill.grant_pointer) == [0, 3, 0, 1]
    assert list(fill.accept_pointer) == [0, 0, 0, 0]


def test_fill_fanout_split_over_two_slots():
    fill = model.Fill(4)
    heads = [_head(0b1110, slot=3), None, None, None]
    avail = np.zeros((4, 4), int)
    avail[1, 1] = 1
    # Slot one: output 1 is kept by input 1, outputs 2 and 3 go to the head
    result = _fill_run(fill, [0, 1, 2, 3], avail, heads, slot_count=5)
    assert result['kind'] == [2, 1, 0, 0] and result['copies'][0] == 0b1100
    assert result['free'] == [0, 0, 0, 0] and list(fill.residual[0, 0]) == [0, 1, 0, 0]
    assert list(fill.mcast_pointer) == [0, 0, 1, 1]
    # Slot two: output 1 remains and the residual empties with free set
    result = _fill_run(fill, [0, 1, 2, 3], np.zeros((4, 4), int), heads, slot_count=6)
    assert result['kind'] == [2, 0, 0, 0] and result['copies'][0] == 0b0010
    assert result['free'] == [1, 0, 0, 0] and not fill.loaded[0, 0]
    # Slot three: the next head is loaded from its own fanout
    heads = [_head(0b0001, slot=4), None, None, None]
    result = _fill_run(fill, [0, 1, 2, 3], np.zeros((4, 4), int), heads, slot_count=7)
    assert result['copies'][0] == 0b0001 and result['free'][0] == 1


def test_fill_multicast_pointer_order():
    fill = model.Fill(4)
    fill.mcast_pointer[2] = 2
    heads = [_head(0b0100), None, _head(0b0100), _head(0b0100)]
    zero = np.zeros((4, 4), int)
    order = []
    for _ in range(3):
        result = _fill_run(fill, [0, 1, 2, 3], zero, heads)
        order.append(result['kind'].index(2))
        heads[order[-1]] = None
    assert order == [2, 3, 0]


# =============================================================================
# Buffer manager multicast heads
# =============================================================================


def _mcell(cls, group, cont, slot):
    return {'cls': cls, 'group': group, 'cont': cont, 'slot': slot}


def test_multicast_heads_per_class_and_fanout():
    bm = model.BufferManagers(4)
    groups = [0] * model.NUM_GROUPS
    groups[5] = 0b0110
    groups[9] = 0b1001
    # A cell enqueued into an empty queue is the head of its class at the end
    # of its slot
    bm.multicast_update(0, _mcell(1, 5, 0, 10), None, groups)
    assert bm.heads[0][1]['fanout'] == 0b0110 and bm.heads[0][1]['slot'] == 10
    assert [h is None for h in bm.heads[0]] == [True, False, True, True]
    # A continuation cell of class 1 waits behind its head, while a cell of
    # class 2 is at once the head of class 2
    bm.multicast_update(0, _mcell(1, 9, 1, 11), None, groups)
    assert bm.heads[0][1]['slot'] == 10
    bm.multicast_update(0, _mcell(2, 9, 0, 12), None, groups)
    assert bm.heads[0][2]['slot'] == 12 and bm.heads[0][2]['fanout'] == 0b1001
    assert bm.heads[0][1]['slot'] == 10 and bm.stored[0] == 3
    # A group write between the cells of a packet leaves the continuation
    # cell with the fanout latched for class 1, and class 2 is untouched
    groups[5] = 0b1111
    bm.multicast_update(0, None, 1, groups)
    assert bm.heads[0][1]['slot'] == 11 and bm.heads[0][1]['fanout'] == 0b0110
    assert bm.heads[0][2]['slot'] == 12
    bm.multicast_update(0, None, 2, groups)
    assert bm.heads[0][2] is None and bm.heads[0][1]['slot'] == 11
    bm.multicast_update(0, None, 1, groups)
    assert bm.heads[0] == [None] * 4 and bm.stored[0] == 0

    # The cont rule is per class: a continuation cell of class 3 takes the
    # fanout of the previous class 3 head, not that of the later class 0 head
    bm = model.BufferManagers(4)
    bm.multicast_update(1, _mcell(3, 5, 0, 1), None, groups)
    bm.multicast_update(1, _mcell(0, 9, 0, 2), None, groups)
    bm.multicast_update(1, _mcell(3, 9, 1, 3), None, groups)
    assert bm.heads[1][3]['fanout'] == 0b1111 and bm.heads[1][0]['fanout'] == 0b1001
    groups[9] = 0b0001
    bm.multicast_update(1, None, 3, groups)
    assert bm.heads[1][3]['slot'] == 3 and bm.heads[1][3]['fanout'] == 0b1111
    # The head of class 0 leaves in the slot of an enqueue into its queue, and
    # the enqueued cell latches the table of that update
    bm.multicast_update(1, _mcell(0, 9, 0, 5), 0, groups)
    assert bm.heads[1][0]['slot'] == 5 and bm.heads[1][0]['fanout'] == 0b0001
    assert bm.stored[1] == 2
    # A flush takes every head
    bm.flush_multicast(1)
    assert bm.heads[1] == [None] * 4 and bm.stored[1] == 0


# =============================================================================
# Searchers
# =============================================================================


def test_searcher_seed_state_rule():
    # Low 31 bits of SEARCH_SEED XOR golden (s + 1), bit 0 forced when zero
    assert model.Searchers(16, 4, 0x9E3779B9).lfsrs[0].state == 1
    assert model.Searchers(16, 4, 0xBC6EF372).lfsrs[1].state == 1
    seed = 0x12345678
    states = [lfsr.state for lfsr in model.Searchers(64, 8, seed).lfsrs]
    for index, state in enumerate(states):
        u = (seed ^ ((0x9E3779B9 * (index + 1)) % (1 << 32))) & 0x7FFFFFFF
        assert state == (u or 1)
    assert len(set(states)) == 8


def test_searcher_lfsr_step():
    # f = s[30] XOR s[27], new state {s[29:0], f}
    lfsr = model.Lfsr(31, 1 << 30)
    lfsr.step()
    assert lfsr.state == 1
    lfsr = model.Lfsr(31, (1 << 30) | (1 << 27))
    lfsr.step()
    assert lfsr.state == 1 << 28
    lfsr = model.Lfsr(31, 1 << 27)
    lfsr.step()
    assert lfsr.state == (1 << 28) | 1


def test_searcher_draws_hand_worked():
    # State 1 at four ports: 1 -> 4 -> 16 -> 64, low two bits 0 every time,
    # so each pairing is N - 1
    searchers = model.Searchers(4, 2, 0x9E3779B9)
    assert searchers.lfsrs[0].state == 1
    assert searchers.pairings()[0] == (3, 3, 3)
    searchers.advance()
    assert searchers.lfsrs[0].state == 64
    # State 0b1001 at four ports: 0b100100 gives pairing 0 -> 3,
    # 0b10010000 gives 3, 0b1001000000 gives 3; state 0b0110 gives 2, 1, 2
    probe = model.Searchers(4, 1, 0)
    probe.lfsrs[0].state = 0b0110
    assert probe.pairings()[0] == (3, 3, 3)
    probe.lfsrs[0].state = 0b10110
    # 0b1011000 -> 0, 0b101100000 -> 0, then 0 again
    assert probe.pairings()[0] == (3, 3, 3)
    # Bit 29 reaches bit 30 after one step and feeds back on the second, so the
    # state after two steps is 0b101 (pairing 1), then 0b10100 and 0b1010000
    probe.lfsrs[0].state = (1 << 29) | 0b1
    assert probe.pairings()[0] == (1, 3, 3)


def test_searcher_draws_never_zero():
    rng = random.Random(3)
    for ports in (4, 16, 64):
        searchers = model.Searchers(ports, 8, rng.getrandbits(32))
        seen = set()
        for _ in range(2000):
            for row in searchers.pairings():
                assert len(row) == 3
                assert all(1 <= d <= ports - 1 for d in row), row
                seen.update(row)
            searchers.advance()
        assert seen == set(range(1, ports)), ports


def test_search_hand_worked_four_ports():
    weights = np.array([[2, 0, 0, 3],
                        [0, 1, 4, 0],
                        [0, 5, 1, 0],
                        [3, 0, 0, 2]])
    # d = 3: (0, 3) gains 3 + 3 - 2 - 2 = 2, (1, 2) gains 4 + 5 - 1 - 1 = 7
    assert model.search([0, 1, 2, 3], (3,), weights) == [3, 2, 1, 0]
    # d = 1 and d = 2 then lose on every pair
    assert model.search([0, 1, 2, 3], (3, 1, 2), weights) == [3, 2, 1, 0]
    # d = 1 first: (0, 1) gains 0 + 0 - 2 - 1 < 0, (2, 3) gains 0 + 0 - 1 - 2 < 0
    assert model.search([0, 1, 2, 3], (1, 1, 1), weights) == [0, 1, 2, 3]
    # A gain of exactly 0 keeps the pair
    flat = np.array([[1, 2, 0, 0], [2, 3, 0, 0], [0, 0, 0, 0], [0, 0, 0, 0]])
    assert model.search([0, 1, 2, 3], (1, 1, 1), flat) == [0, 1, 2, 3]
    # From [3, 2, 1, 0] with d = 1: (0, 1) gains 1 + 0 - 0 - 0, (2, 3) gains 0 + 0 - 0 - 1
    step = np.array([[0, 0, 1, 0], [0, 0, 0, 0], [0, 0, 0, 0], [1, 0, 0, 0]])
    assert model.search([3, 2, 1, 0], (1,), step) == [2, 3, 1, 0]


def test_searcher_never_lowers_its_weight():
    rng = np.random.default_rng(5)
    for ports in (4, 16, 64):
        rows = np.arange(ports)
        for _ in range(200):
            weights = rng.integers(0, 256, (ports, ports)) * (rng.random((ports, ports)) < 0.5)
            start = list(rng.permutation(ports))
            pairings = tuple(int(x) for x in rng.integers(1, ports, 3))
            before = int(weights[rows, start].sum())
            matching = list(start)
            for d in pairings:
                following = model.search(matching, (d,), weights)
                assert sorted(following) == list(range(ports))
                assert int(weights[rows, following].sum()) >= int(weights[rows, matching].sum())
                matching = following
            assert model.search(start, pairings, weights) == matching
            assert int(weights[rows, matching].sum()) >= before


def _scheduler_records(argv):
    args = model.build_parser().parse_args(argv)
    return model.run_scheduler(args, args.ports, args.slots, np.random.default_rng(args.seed))


def test_searchers_start_from_chosen_two_back():
    run = _scheduler_records(['--mode', 'sched', '--ports', '4', '--traffic', 'uniform',
                              '--load', '0.9', '--slots', '300', '--seed', '3'])
    assert run['searchers'] == 2
    records = run['records']
    searchers = model.Searchers(4, 2, model.RESET_CONFIG['search_seed'])
    rows = np.arange(4)
    wins = 0
    for k, record in enumerate(records):
        result = record['result']
        start = list(range(4)) if k < 2 else records[k - 2]['result']['chosen']
        if k >= 1:
            assert result['pairings'] == searchers.pairings()
            searchers.advance()
        for index in (1, 2):
            candidate = result['candidates'][index]
            assert candidate == model.search(start, result['pairings'][index - 1],
                                             record['snapshot'])
            assert (int(record['snapshot'][rows, candidate].sum())
                    >= int(record['snapshot'][rows, start].sum()))
        held = list(range(4)) if k < 1 else records[k - 1]['result']['chosen']
        assert result['candidates'][0] == held
        assert len(result['candidates']) == 5 and len(result['sums']) == 5
        assert result['candidates'][4] == model.greedy(record['snapshot'])
        wins += result['chosen_index'] in (1, 2)
    assert wins > 0
    # Computation 0 works on a zero snapshot, so every searcher keeps the identity
    assert records[0]['result']['candidates'][1:3] == [[0, 1, 2, 3]] * 2


def test_search_seed_load_reloads_at_slot_end():
    base = ['--mode', 'sched', '--ports', '16', '--traffic', 'uniform', '--load', '0.9',
            '--slots', '40', '--seed', '2']
    run = _scheduler_records(base + ['--event', '10:4:search_seed=1234abcd',
                                     '--event', '20:7:seed_load=1'])
    plain = _scheduler_records(base)
    pairings = [r['result']['pairings'] for r in run['records']]
    reference = [r['result']['pairings'] for r in plain['records']]
    # Computation 21 still draws from the state held in slot 20
    assert pairings[:22] == reference[:22]
    fresh = model.Searchers(16, 4, 0x1234ABCD)
    for k in range(22, 40):
        assert pairings[k] == fresh.pairings(), k
        fresh.advance()
    assert pairings[22] != reference[22]


def test_no_searchers_gives_two_candidates():
    run = _scheduler_records(['--mode', 'sched', '--ports', '16', '--traffic', 'uniform',
                              '--load', '0.9', '--slots', '50', '--seed', '1',
                              '--searchers', '0'])
    assert all(len(r['result']['candidates']) == 2 for r in run['records'])

# =============================================================================
# Buffer manager class round robin
# =============================================================================


def test_class_round_robin():
    bm = model.BufferManagers(2)
    for cls in (0, 0, 0, 2, 2, 3):
        bm.fifo[0][1][cls].append(7)
    weights = 0x1112
    picks = []
    for _ in range(6):
        cls = bm.pick(0, 1, weights)
        picks.append(cls)
        bm.fifo[0][1][cls].popleft()
    assert picks == [0, 0, 2, 3, 0, 2]
    assert bm.pick(0, 1, weights) is None
    # A weight of 0 acts as 1
    bm = model.BufferManagers(2)
    for cls in (1, 1, 2):
        bm.fifo[1][0][cls].append(3)
    assert [bm.pick(1, 0, 0x0000) for _ in range(1)] == [1]
    bm.fifo[1][0][1].popleft()
    assert bm.pick(1, 0, 0x0000) == 2

# =============================================================================
# Whole runs
# =============================================================================


def _run(argv):
    folder = tempfile.mkdtemp()
    assert model.main(argv + ['--out', folder]) == 0
    return folder


def _summary(folder):
    values = {}
    with open(os.path.join(folder, 'summary.txt')) as handle:
        for line in handle:
            key, value = line.split()
            values[key] = int(value)
    return values


def test_single_cell_queues_go_to_the_round():
    # The fill sees a cell in the ledger of its enqueue slot, one slot before
    # any snapshot, so the round serves nearly every single-cell queue
    folder = _run(['--mode', 'sched', '--ports', '16', '--traffic', 'single',
                   '--load', '0.95', '--slots', '400', '--seed', '2'])
    stats = _summary(folder)
    assert stats['round_grants'] > 0.9 * stats['grants']
    assert stats['null'] == 0


def test_uniform_traffic_needs_corrections():
    folder = _run(['--mode', 'sched', '--ports', '16', '--traffic', 'uniform',
                   '--load', '0.9', '--slots', '400', '--seed', '2'])
    stats = _summary(folder)
    assert stats['r1_flips'] > 0 and stats['round_grants'] > 0
    assert stats['null'] == 0


def test_scheduler_run_conserves_cells():
    folder = _run(['--mode', 'sched', '--ports', '8', '--traffic', 'uniform',
                   '--load', '0.9', '--slots', '600', '--seed', '9', '--stall-prob', '0.3'])
    stats = _summary(folder)
    assert stats['accepted'] + stats['refused'] == stats['offered']
    assert stats['served'] <= stats['accepted'] and stats['served'] > 0
    lines = open(os.path.join(folder, 'snapshot.hex')).read().split()
    assert len(lines) == 600 * 8 and all(int(x, 16) == 0 for x in lines[:8])


def test_multicast_run_delivers_every_fanout_once():
    run = _scheduler_records(['--mode', 'sched', '--ports', '8', '--traffic', 'uniform',
                              '--load', '0.6', '--slots', '800', '--seed', '5',
                              '--stall-prob', '0.1', '--mcast-rate', '0.05',
                              '--mcast-cells', '4', '--groups', '0=ff,1=81,2=0c,3=70',
                              '--event', '0:0:mc_age_threshold=20',
                              '--event', '300:2:group1=3'])
    stats = run['stats']
    assert stats['mc_free'] > 100 and stats['reserved_outputs'] > 0
    assert stats['round_grants'] > 0 and stats['group_changed_in_packet'] > 0
    gathered = [[0] * model.NUM_CLASSES for _ in range(8)]
    for k, record in enumerate(run['records']):
        fill = record['result']['fill']
        for i in range(8):
            cls = fill['mc_class'][i]
            head = record['heads'][i][cls]
            copies = fill['copies'][i]
            assert gathered[i][cls] & copies == 0
            gathered[i][cls] |= copies
            if copies:
                assert fill['nominated'][i] == cls
                assert head is not None and copies & ~head['fanout'] == 0
            if fill['free'][i]:
                assert gathered[i][cls] == head['fanout'], (k, i)
                gathered[i][cls] = 0
            if k + 1 < len(run['records']):
                after = run['records'][k + 1]
                assert after['grant_kind'][i] == fill['kind'][i]
                assert after['grant_class'][i] == cls
                for j in range(8):
                    selected = run['records'][k + 3]['xsel'][j] if k + 3 < 800 else None
                    if (copies >> j) & 1 and k + 3 < 800:
                        assert selected == i
    assert stats['mc_free'] + stats['releases'] <= stats['mc_accepted']


def test_disables_flush_queues_and_answer_grants_with_nulls():
    run = _scheduler_records(['--mode', 'sched', '--ports', '4', '--traffic', 'uniform',
                              '--load', '0.9', '--slots', '600', '--seed', '5',
                              '--stall-prob', '0.05', '--mcast-rate', '0.05',
                              '--mcast-cells', '3', '--groups', '1=6,2=f',
                              '--event', '100:3:in_en=d', '--event', '250:0:in_en=f',
                              '--event', '300:6:out_en=b', '--event', '450:0:out_en=f'])
    stats = run['stats']
    records = run['records']
    assert stats['input_disables'] == 1 and stats['output_disables'] == 1
    assert stats['flushes'] > 0 and stats['null'] > 0 and stats['discarded'] > 0
    for t, record in enumerate(records):
        in_off = t in range(100, 250)
        out_off = t in range(300, 450)
        # Nothing enqueued for an inactive port, and no grants to input 1
        # once the computation before has been presented
        assert not (in_off and record['enq'][1] is not None)
        assert not (out_off and any(e is not None and e[0] == 2 for e in record['enq']))
        if t in range(101, 251):
            assert record['grants'][1] is None and record['grant_kind'][1] == 0
        if in_off:
            assert record['heads'][1] == [None] * model.NUM_CLASSES
        # Flushes only on edges of inactive ports
        for i, j in enumerate(record['flush']):
            if j is not None:
                assert (i == 1 and in_off) or (j == 2 and out_off), (t, i, j)
        # A null dequeue answers a grant whose edge was flushed in its slot
        for i, event in enumerate(record['deq']):
            if event is not None and event[1]:
                assert records[t - 1]['flush'][i] == event[0]
                assert records[t - 1]['grants'][i] == event[0]
    granted = records[100]['grants'][1]
    assert granted is not None and records[100]['flush'][1] == granted
    assert records[101]['deq'][1] == (granted, 1, 0)


def test_stalled_output_loses_credit():
    folder = _run(['--mode', 'sched', '--ports', '16', '--traffic', 'uniform',
                   '--load', '0.9', '--slots', '600', '--seed', '4',
                   '--stall', '3:100:500'])
    stats = _summary(folder)
    assert stats['creditless_held_lost'] > 0


def test_top_truncation_and_drops():
    folder = _run(['--mode', 'top', '--ports', '16', '--traffic', 'uniform', '--load', '0.5',
                   '--slots', '300', '--seed', '1', '--lengths', 'fixed:100',
                   '--format-error-rate', '0.5', '--disable-output', '5'])
    stim = [int(x, 16) for x in open(os.path.join(folder, 'stim.hex')).read().split()]
    expect = [int(x, 16) for x in open(os.path.join(folder, 'expect.hex')).read().split()]
    assert stim[0] == len(stim) - 1 and expect[0] == len(expect) - 1
    errors = {}
    for word in stim[1:]:
        port, error_beat = (word >> 32) & 0xFF, (word >> 48) & 0xFF
        dest = (word >> 16) & 0x3F
        assert word & 0xFFFF == 100
        errors.setdefault(port, []).append((error_beat, dest))
    for word in expect[1:]:
        size, flag, out = word & 0xFFFF, (word >> 16) & 1, (word >> 24) & 0xFF
        source, n = (word >> 32) & 0x3F, word >> 48
        error_beat, dest = errors[source][n]
        assert out == dest and out != 5
        if error_beat == 0xFF:
            assert (size, flag) == (100, 0)
        else:
            assert error_beat in (1, 2, 3) and (size, flag) == (32 * error_beat, 1)


def _words(folder, name):
    words = [int(x, 16) for x in open(os.path.join(folder, name)).read().split()]
    assert words[0] == len(words) - 1
    return words[1:]


def _counters(folder, ports):
    words = _words(folder, 'counters.hex')
    names = model.COUNTER_NAMES
    assert len(words) == len(names) * ports
    return [{name: (words[len(names) * p + k] & model.MASK32, words[len(names) * p + k] >> 32)
             for k, name in enumerate(names)} for p in range(ports)]


def test_top_multicast_fanout_and_group_drop():
    folder = _run(['--mode', 'top', '--ports', '16', '--traffic', 'uniform', '--load', '0.5',
                   '--slots', '200', '--seed', '3', '--lengths', 'imix', '--mcast-rate', '0.4',
                   '--mcast-groups', '1,2,3', '--group', '1:0x8005', '--group', '2:0x10000'])
    stim = _words(folder, 'stim.hex')
    expect = _words(folder, 'expect.hex')
    counters = _counters(folder, 16)
    sent = {}
    for word in stim:
        port = (word >> 32) & 0xFF
        sent.setdefault(port, []).append(word)
    copies = {}
    order = {}
    for word in expect:
        out, tid, n = (word >> 24) & 0xFF, (word >> 32) & 0x1FF, word >> 48
        source = tid & 0x3F
        packet = sent[source][n]
        user = (packet >> 16) & 0x1FF
        assert tid >> 8 == user >> 8 and (tid >> 6) & 3 == (user >> 6) & 3
        if user >> 8:
            copies.setdefault((source, n), set()).add(out)
        assert order.get((out, tid), -1) < n
        order[(out, tid)] = n
    group_drops = [0] * 16
    for port, packets in sent.items():
        for n, word in enumerate(packets):
            user = (word >> 16) & 0x1FF
            if user >> 8 and user & 0x3F == 1:
                assert copies[(port, n)] == {0, 2, 15}
            elif user >> 8:
                assert (port, n) not in copies
                group_drops[port] += 1
    assert sum(group_drops) > 0
    for port in range(16):
        c = counters[port]
        assert c['RX_DROP_GROUP'] == (group_drops[port],) * 2
        assert c['RX_DROPS'][0] == sum(c[k][0] for k in ('RX_DROP_DEST', 'RX_DROP_FORMAT',
                                                         'RX_DROP_DISABLED', 'RX_DROP_GROUP'))
        # Every output takes more than the class limit of cells of some class,
        # so the class limit can turn grants into null cells
        assert c['BUF_CELLS'] == (0, 0) and c['TX_NULL_CELLS'] == (0, model.MASK32)
        assert c['RX_CELLS'][0] <= c['RX_CELLS'][1]
        assert c['EGR_FIFO_HWM'][1] == 64 and c['BUF_HWM'][1] <= 512
    assert counters[0]['TX_MCAST_PACKETS'][0] == sum(1 for s in copies.values() if 0 in s)


def test_top_multicast_cell_closes_at_first_end():
    packets = [{'port': 0, 'n': n, 'length': size, 'dest': 4, 'cls': 1, 'mcast': 1,
                'error_beat': 0xFF, 'idle': 0, 'disabled': False}
               for n, size in enumerate((200, 100, 50, 30, 300))]
    groups = {4: 0b110}
    outcomes = [model.ingress_outcome(p, 4, groups) for p in packets]
    delivered, terminations, orphans, cells = model.segment_and_reassemble(packets, 4, outcomes)
    # 200 + 40 of 100 fill cell 0; cell 1 (cont) ends at packet 1; 50, 30 and
    # 160 of 300 share cell 2; cell 3 (cont) holds the last 140
    assert cells[0] == 4 and not terminations and not orphans
    assert sorted(d for d in delivered if d[0] == 1) == \
        [(1, 1, 0, 1, n, size, 0) for n, size in enumerate((200, 100, 50, 30, 300))]
    assert {d[0] for d in delivered} == {1, 2}


def test_top_group_write_gives_optional_copies():
    folder = _run(['--mode', 'top', '--ports', '16', '--traffic', 'uniform', '--load', '0.5',
                   '--slots', '200', '--seed', '5', '--lengths', 'imix', '--mcast-rate', '0.5',
                   '--mcast-groups', '1', '--group', '1:0x0003', '--write', '800:0x0808:0x0006'])
    expect = _words(folder, 'expect.hex')
    events = _words(folder, 'events.hex')
    assert events == [0x0808 | (800 << 16) | (0x6 << 32)]
    flags = {}
    for word in expect:
        if (word >> 40) & 1:
            flags.setdefault((word >> 24) & 0xFF, set()).add((word >> 17) & 1)
    assert flags == {0: {1}, 1: {0}, 2: {1}}
    counters = _counters(folder, 16)
    assert counters[1]['TX_PACKETS'][0] == counters[1]['TX_PACKETS'][1]
    assert counters[0]['TX_PACKETS'][0] < counters[0]['TX_PACKETS'][1]


def test_top_two_drop_causes_refused():
    packet = {'port': 0, 'n': 0, 'length': 64, 'dest': 20, 'cls': 0, 'mcast': 0,
              'error_beat': 0, 'idle': 0, 'disabled': False}
    try:
        model.ingress_outcome(packet, 16)
    except SystemExit:
        return
    raise AssertionError('a packet with two drop causes was given an outcome')


def test_top_permutation_traffic_balances_outputs():
    folder = _run(['--mode', 'top', '--ports', '16', '--traffic', 'permutation', '--load', '0.9',
                   '--slots', '400', '--seed', '2', '--lengths', 'uniform:64:1500'])
    per_input = {}
    for word in _words(folder, 'stim.hex'):
        per_input.setdefault((word >> 32) & 0xFF, []).append((word >> 16) & 0x3F)
    for dests in per_input.values():
        for start in range(0, len(dests) - 15, 16):
            assert sorted(dests[start:start + 16]) == list(range(16))


def test_top_disable_marks_cut_copies():
    folder = _run(['--mode', 'top', '--ports', '16', '--traffic', 'uniform', '--load', '0.6',
                   '--slots', '200', '--seed', '4', '--lengths', 'imix', '--mcast-rate', '0.2',
                   '--mcast-groups', '1', '--group', '1:0x0330',
                   '--disable', 'input:2:1000:10', '--disable', 'output:5:1500:done'])
    assert _words(folder, 'disables.hex') == [
        1000 | (2 << 32) | (10 << 48),
        1500 | (5 << 32) | (1 << 40) | (model.ENABLE_AFTER_DONE << 48)]
    seen = {False: 0, True: 0}
    for word in _words(folder, 'expect.hex'):
        out, source, cut = (word >> 24) & 0xFF, (word >> 32) & 0x3F, (word >> 18) & 1
        assert cut == (source == 2 or out == 5)
        seen[bool(cut)] += 1
    assert seen[False] and seen[True]
    counters = _counters(folder, 16)
    # Packets of the input and to the output may be dropped, cut or whole
    assert counters[2]['RX_PACKETS'][0] == 0 and counters[2]['RX_DROP_DISABLED'][1] > 0
    assert counters[5]['TX_PACKETS'][0] == 0 and counters[5]['TX_ERRORS'][1] > 0
    assert all(c['TX_NULL_CELLS'][1] == model.MASK32 for c in counters)
    assert all(c['BUF_CELLS'] == (0, 0) for c in counters)
    for p in (0, 1, 3):
        assert counters[p]['RX_DROP_FORMAT'] == (0, 0)
        assert counters[p]['RX_DROPS'][0] <= counters[p]['RX_DROPS'][1]


def test_top_disable_refuses_malformed():
    for item in ('input:2:100', 'port:2:100:done', 'input:16:100:done', 'output:1:5:0'):
        try:
            _run(['--mode', 'top', '--ports', '16', '--slots', '20', '--disable', item])
        except SystemExit:
            continue
        raise AssertionError(f'--disable {item} was taken')


def test_top_hotspot_traffic_sends_half_to_the_hot_output():
    folder = _run(['--mode', 'top', '--ports', '16', '--traffic', 'hotspot', '--hot', '5',
                   '--load', '0.9', '--slots', '400', '--seed', '3', '--lengths', 'imix'])
    dests = [(word >> 16) & 0x3F for word in _words(folder, 'stim.hex')]
    share = dests.count(5) / len(dests)
    assert abs(share - (0.5 + 0.5 / 16)) < 0.03, share
    assert len(set(dests)) == 16


def test_top_flow_sends_one_input_to_one_output():
    folder = _run(['--mode', 'top', '--ports', '16', '--traffic', 'hotspot', '--hot', '5',
                   '--load', '0.9', '--slots', '300', '--seed', '3', '--lengths', 'imix',
                   '--flow', '3:9'])
    per_input = {}
    for word in _words(folder, 'stim.hex'):
        per_input.setdefault((word >> 32) & 0xFF, []).append((word >> 16) & 0x3F)
    assert set(per_input[3]) == {9}
    assert len(set(per_input[4])) > 1
    for item in ('3', '3:16', '3:9,4:9'):
        try:
            _run(['--mode', 'top', '--ports', '16', '--slots', '20', '--flow', item])
        except SystemExit:
            continue
        raise AssertionError(f'--flow {item} was taken')



def test_top_multicast_start_and_mixed_lengths():
    folder = _run(['--mode', 'top', '--ports', '16', '--traffic', 'diagonal', '--load', '0.8',
                   '--slots', '300', '--seed', '5', '--lengths', 'mixed:64:9216',
                   '--mcast-rate', '0.2', '--mcast-start', '400', '--mcast-groups', '0',
                   '--group', '0:0xffff'])
    when = {}
    lengths = []
    multicast = 0
    for word in _words(folder, 'stim.hex'):
        port, idle, length = (word >> 32) & 0xFF, (word >> 40) & 0xFF, word & 0xFFFF
        start = when.get(port, 0) + idle
        user = (word >> 16) & 0x1FF
        if user >> 8:
            multicast += 1
            assert start >= 400, (port, start)
        else:
            assert user & 0x3F in (port, (port + 1) % 16), 'unicast off the diagonal'
        when[port] = start + -(-length // 32)
        lengths.append(length)
    assert multicast > 0
    assert min(lengths) >= 64 and max(lengths) <= 9216
    assert lengths.count(64) > len(lengths) / 8 and any(length > 1518 for length in lengths)
    counters = _counters(folder, 16)
    assert all(c['RX_DROPS'] == (0, 0) for c in counters)


def test_top_format_error_beat_fits_its_field():
    folder = _run(['--mode', 'top', '--ports', '16', '--traffic', 'uniform', '--load', '0.9',
                   '--slots', '600', '--seed', '6', '--lengths', 'fixed:9216',
                   '--format-error-rate', '0.5'])
    beats = [(word >> 48) & 0xFF for word in _words(folder, 'stim.hex')]
    assert all(word >> 56 == 0 for word in _words(folder, 'stim.hex'))
    errors = [beat for beat in beats if beat != 0xFF]
    assert errors and max(errors) < 0xFF and max(errors) > 200

# =============================================================================
# Priority flow control at the slot level
# =============================================================================


def _edge_events(run, ports):
    """Cells of every (input, output, class) after each slot, rebuilt from the
    arrivals, the class picks and the flushes of the records."""
    cells = np.zeros((ports, ports, model.NUM_CLASSES), np.int64)
    picked = [None] * ports
    after = []
    for record in run['records']:
        for i in range(ports):
            cell = record['arrivals'][i]
            if record['enq'][i] is not None:
                cells[i, cell[0], cell[1]] += 1
            event = record['deq'][i]
            if event is not None and not event[1]:
                j, cls = picked[i]
                assert j == event[0]
                cells[i, j, cls] -= 1
            j = record['flush'][i]
            if j is not None:
                cells[i, j] = 0
        picked = [None if pick is None else (pick[0], pick[1]) for pick in record['picks']]
        after.append(cells.copy())
    return after


def test_class_pick_skips_blocked_classes():
    bm = model.BufferManagers(2)
    for cls in (0, 0, 1, 2, 3):
        bm.fifo[0][1][cls].append(5)
    weights = 0x1112
    blocked = (True, False, True, False)
    picks = []
    for _ in range(2):
        cls = bm.pick(0, 1, weights, blocked)
        picks.append(cls)
        bm.fifo[0][1][cls].popleft()
    assert picks == [1, 3]
    # Only blocked classes left: a null cell, pointer and count unchanged
    pointer, count = int(bm.pointer[0, 1]), int(bm.count[0, 1])
    assert bm.pick(0, 1, weights, blocked) is None
    assert (int(bm.pointer[0, 1]), int(bm.count[0, 1])) == (pointer, count)
    # Unblocked again, the round robin goes on from class 3
    assert bm.pick(0, 1, weights) == 0
    assert bm.pick(0, 1, weights) == 0
    assert bm.pick(0, 1, weights) == 2
    # The weighted stay on a class ends when it becomes blocked
    bm = model.BufferManagers(2)
    for cls in (0, 0, 0, 1):
        bm.fifo[1][0][cls].append(1)
    assert bm.pick(1, 0, 0x0003) == 0
    bm.fifo[1][0][0].popleft()
    assert bm.pick(1, 0, 0x0003, (True, False, False, False)) == 1


def test_eligible_count_rule():
    cells = np.zeros((2, 2, 4), np.int64)
    cells[0, 1] = (5, 1, 0, 2)
    cells[1, 0] = (0, 0, 1, 0)
    blocked = np.zeros((2, 4), bool)
    assert model.eligible_counts(cells, blocked).tolist() == [[0, 3], [1, 0]]
    blocked[1, 0] = True
    assert model.eligible_counts(cells, blocked).tolist() == [[0, 3], [1, 0]]
    blocked[1, 3] = True
    assert model.eligible_counts(cells, blocked).tolist() == [[0, 1], [1, 0]]
    blocked[0, 2] = True
    assert model.eligible_counts(cells, blocked).tolist() == [[0, 1], [0, 0]]


def test_eligible_count_with_grants_in_flight():
    ports = 4
    config = _config(ports)
    sched = model.SchedulerModel(ports, config)
    none = [None] * ports
    returns = np.zeros(ports, np.int64)
    blocked = np.zeros((ports, 4), bool)
    blocked[2, 1] = True
    elig = np.zeros((ports, ports), np.int64)

    # Edge (0, 2): 40 cells of blocked class 1 and one of class 0, so e = 1
    sched.occ[0, 2] = 40
    elig[0, 2] = 1
    weights = sched.ledger_update(0, none, none, none, returns, config, none, elig, blocked)
    assert weights[0, 2] == model.compress(41) or weights[0, 2] == model.compress(40)
    assert int(weights[0, 2]) == model.compress(int(sched.avail()[0, 2]))

    # Granted once: e = 1 does not exceed one grant in flight, so it weighs 0
    grant = [2, None, None, None]
    weights = sched.ledger_update(1, none, none, grant, returns, config, none, elig, blocked)
    assert sched.gif[0, 2] == 1 and sched.avail()[0, 2] > 0 and weights[0, 2] == 0

    # The fill treats it as empty: neither kept from the matching nor taken in the round
    sched.snapshot = weights
    result = sched.compute(1, weights)
    assert result['grants'][0] is None and result['fill']['round'] == 0

    # A second unblocked cell makes it eligible with the grant in flight
    elig[0, 2] = 2
    weights = sched.ledger_update(2, none, none, none, returns, config, none, elig, blocked)
    assert weights[0, 2] == model.compress(int(sched.avail()[0, 2])) and weights[0, 2] > 0
    sched.snapshot = weights
    assert sched.compute(2, weights)['grants'][0] == 2

    # The eligible count saturates at 3
    cells = np.zeros((ports, ports, 4), np.int64)
    cells[3, 0, 0] = 9
    assert model.eligible_counts(cells, np.zeros((ports, 4), bool))[3, 0] == model.ELIG_MAX


def test_p1_blocked_input_beside_second_input():
    # Input 0 holds about 100 cells of class 1, blocked at output 2, and a
    # trickle of class 0 every third slot; input 1 offers 0.5 of class 0
    slots = 20000
    argv = ['--mode', 'sched', '--ports', '4', '--traffic', 'flows', '--slots', str(slots),
            '--seed', '41',
            '--cell-flow', '0:2:1:0.65:0:150', '--cell-flow', '0:2:0:0.3333',
            '--cell-flow', '1:2:0:0.5', '--block', f'2:1:0:{slots}']
    rises = [3000 + 1500 * k for k in range(10)]
    for start in rises:
        argv += ['--block', f'2:0:{start}:{start + 3}']
    run = _scheduler_records(argv)
    stats = run['stats']
    served = [0, 0]
    offered = [0, 0]
    for record in run['records']:
        for i in (0, 1):
            offered[i] += record['arrivals'][i] is not None
            event = record['deq'][i]
            served[i] += event is not None and not event[1]
    held = int(run['records'][-1]['held'][0, 1])
    assert 85 <= held <= 115, held
    assert served[1] >= 0.99 * offered[1], (served, offered)
    # Null cells only from grants picked within two slots of a rise of a class
    # of output 2, at most two per rise
    assert stats['null_outside_window'] == 0 and stats['null_flushed'] == 0
    assert 0 < stats['null_blocked'] <= model.NULLS_PER_RISE * len(rises), stats['null_blocked']

    # Counted over every class, as in the finding, the second input falls short
    eligible_counts = model.eligible_counts
    model.eligible_counts = lambda cells, blocked: np.minimum(model.ELIG_MAX, cells.sum(axis=2))
    try:
        plain = _scheduler_records(argv[:7] + ['3000'] + argv[8:])
    finally:
        model.eligible_counts = eligible_counts
    lost = [0, 0]
    for record in plain['records']:
        event = record['deq'][1]
        lost[0] += record['arrivals'][1] is not None
        lost[1] += event is not None and not event[1]
    assert lost[1] < 0.9 * lost[0] and plain['stats']['null_blocked'] > 500


def test_vectors_carry_eligible_counts_and_picks():
    ports = 8
    run = _scheduler_records(['--mode', 'sched', '--ports', str(ports), '--traffic', 'uniform',
                              '--load', '0.9', '--slots', '800', '--seed', '12',
                              '--stall-prob', '0.05', '--block-toggle', '0.03',
                              '--block-outputs', '3c', '--event', '400:3:in_en=ef'])
    stats = run['stats']
    assert stats['null_blocked'] > 0 and stats['null_outside_window'] == 0
    cells = _edge_events(run, ports)
    previous = np.zeros((ports, 4), bool)
    for slot, record in enumerate(run['records']):
        blocked = record['block']
        unblocked = (cells[slot] * ~previous[None, :, :]).sum(axis=2)
        assert (record['elig'] == np.minimum(3, unblocked)).all(), slot
        previous = blocked
        for i, pick in enumerate(record['picks']):
            assert (pick is None) == (record['grants'][i] is None)
            if pick is None:
                continue
            j, cls, blocked_null = pick
            ready = [c for c in range(4) if cells[slot][i, j, c] and not blocked[j, c]]
            assert (cls is None) == (not ready), (slot, i)
            assert cls is None or cls in ready
            assert blocked_null == (cls is None and cells[slot][i, j].any())
    folder = tempfile.mkdtemp()
    model.write_sched_vectors(run, folder)
    block = [int(x, 16) for x in open(os.path.join(folder, 'block.hex')).read().split()]
    elig = [int(x, 16) for x in open(os.path.join(folder, 'elig.hex')).read().split()]
    picks = [int(x, 16) for x in open(os.path.join(folder, 'pick.hex')).read().split()]
    assert len(block) == 800 and len(elig) == len(picks) == 800 * ports
    for slot in (0, 377, 799):
        record = run['records'][slot]
        assert block[slot] == sum(int(record['block'][o, c]) << (4 * o + c)
                                  for o in range(ports) for c in range(4))
        for i in range(ports):
            word = elig[slot * ports + i]
            assert [(word >> (2 * o)) & 3 for o in range(ports)] == list(record['elig'][i])
            pick = record['picks'][i]
            assert (picks[slot * ports + i] & 1) == (pick is not None)


def test_xoff_hysteresis():
    config = _config(2, xoff_threshold0=5, xon_threshold0=2, xoff_threshold2=0x7FF,
                     xon_threshold2=0)
    xoff = np.zeros((2, 4), bool)
    levels = []
    for count in (0, 3, 4, 5, 6, 4, 3, 2, 3, 4, 5, 9, 0):
        held = np.zeros((2, 4), np.int64)
        held[0, 0] = count
        held[0, 2] = 1000
        xoff = model.xoff_update(xoff, held, config, [True, True])
        levels.append(int(xoff[0, 0]))
        assert not xoff[0, 2] and not xoff[1].any()
    assert levels == [0, 0, 0, 1, 1, 1, 1, 0, 0, 0, 1, 1, 0]
    # Low while the input is inactive, and it rises afresh when active
    held = np.zeros((2, 4), np.int64)
    held[:, 0] = 8
    xoff = model.xoff_update(xoff, held, config, [True, True])
    assert xoff[:, 0].all()
    xoff = model.xoff_update(xoff, held, config, [False, True])
    assert not xoff[0].any() and xoff[1, 0]
    held[:, 0] = 4
    xoff = model.xoff_update(xoff, held, config, [True, True])
    assert not xoff[0, 0] and xoff[1, 0]
    # An XON threshold at or above the XOFF threshold: XOFF falls below XOFF_THRESHOLD
    equal = _config(1, xoff_threshold1=4, xon_threshold1=6, xoff_threshold3=0,
                    xon_threshold3=0)
    xoff = np.zeros((1, 4), bool)
    levels = []
    for count in (3, 4, 5, 6, 7, 6, 4, 3, 5):
        held = np.array([[0, count, 0, count]], np.int64)
        xoff = model.xoff_update(xoff, held, equal, [True])
        levels.append(int(xoff[0, 1]))
        # A threshold of 0 keeps XOFF low
        assert not xoff[0, 3]
    assert levels == [0, 1, 1, 1, 1, 1, 1, 0, 1]


def test_xoff_follows_blocked_class_only():
    ports = 4
    run = _scheduler_records(['--mode', 'sched', '--ports', str(ports), '--traffic', 'flows',
                              '--slots', '1500', '--seed', '7',
                              '--cell-flow', '0:1:2:0.4', '--cell-flow', '0:3:0:0.4',
                              '--cell-flow', '2:1:2:0.3:0:600', '--cell-flow', '3:2:0:0.5',
                              '--block', '1:2:100:900',
                              '--event', '0:0:xoff_threshold2=28',
                              '--event', '0:0:xon_threshold2=1e',
                              '--event', '0:0:xoff_threshold0=28',
                              '--event', '0:0:xon_threshold0=1e',
                              '--event', '1000:2:in_en=e', '--event', '1010:2:in_en=f'])
    xoff = np.zeros((ports, 4), bool)
    config = _config(ports, xoff_threshold2=40, xon_threshold2=30, xoff_threshold0=40,
                     xon_threshold0=30)
    rose = set()
    for slot, record in enumerate(run['records']):
        active = [not (1000 <= slot < 1010 and i == 0) for i in range(ports)]
        xoff = model.xoff_update(xoff, record['held'], config, active)
        assert (record['xoff'] == xoff).all(), slot
        rose.update((i, c) for i, c in zip(*np.nonzero(xoff)))
    assert rose == {(0, 2), (2, 2)}, rose
    assert not run['records'][1005]['xoff'][0].any()
    assert run['stats']['xoff_slots'] > 300


def test_multicast_blocked_output_stays_in_residual():
    fill = model.Fill(4)
    avail = np.zeros((4, 4), int)
    heads = _by_class([None, _head(0b1010, cls=2), None, None])
    blocked = np.zeros((4, 4), bool)
    blocked[3, 2] = True
    blocked[1, 0] = True
    result = fill.run([0, 1, 2, 3], avail, np.full(4, 64), _config(4), heads, 1, blocked)
    assert result['copies'][1] == 0b0010 and result['free'][1] == 0
    assert list(fill.residual[1, 2]) == [0, 0, 0, 1] and result['blocked_waits'] == 1
    # Still blocked: the head waits and gets no release
    result = fill.run([0, 1, 2, 3], avail, np.full(4, 64), _config(4), heads, 2, blocked)
    assert result['kind'][1] == model.GRANT_NONE and list(fill.residual[1, 2]) == [0, 0, 0, 1]
    blocked[3, 2] = False
    result = fill.run([0, 1, 2, 3], avail, np.full(4, 64), _config(4), heads, 3, blocked)
    assert result['copies'][1] == 0b1000 and result['free'][1] == 1

    # An aged head reserves only its unblocked outputs, so input 3 keeps output 3
    fill = model.Fill(4)
    avail = np.eye(4, dtype=int)
    heads = _by_class([_head(0b1010, cls=1), None, None, None])
    blocked = np.zeros((4, 4), bool)
    blocked[3, 1] = True
    result = fill.run([0, 1, 2, 3], avail, np.full(4, 64), _config(4, mc_age_threshold=10),
                      heads, 50, blocked)
    assert result['aged'] == 1 and result['reserved'] == 1 and result['stolen'] == 1
    assert result['grants'] == [None, None, 2, 3] and result['copies'][0] == 0b0010
    # Every residual output blocked: it reserves nothing and keeps its unicast edge
    blocked[1, 1] = True
    fill = model.Fill(4)
    result = fill.run([0, 1, 2, 3], avail, np.full(4, 64), _config(4, mc_age_threshold=10),
                      heads, 50, blocked)
    assert result['reserved'] == 0 and result['grants'] == [0, 1, 2, 3]
    assert result['copies'] == [0, 0, 0, 0] and result['passed_over'] == 1


def test_multicast_run_with_blocked_outputs_conserves_copies():
    ports = 8
    run = _scheduler_records(['--mode', 'sched', '--ports', str(ports), '--traffic', 'uniform',
                              '--load', '0.6', '--slots', '1200', '--seed', '3',
                              '--stall-prob', '0.05', '--mcast-rate', '0.05',
                              '--mcast-cells', '3', '--groups', '1=ff,2=0c,3=81',
                              '--block-toggle', '0.05', '--block-outputs', '0f',
                              '--event', '0:0:mc_age_threshold=30'])
    stats = run['stats']
    assert stats['blocked_waits'] > 0 and stats['mc_free'] > 50
    for k, record in enumerate(run['records'][:-1]):
        fill = record['result']['fill']
        for i in range(ports):
            for j in range(ports):
                if (fill['copies'][i] >> j) & 1:
                    assert not record['block'][j, fill['mc_class'][i]], (k, i, j)


# =============================================================================
# Multicast heads per class and their nomination
# =============================================================================


def _class_heads(entries, ports=4):
    """Head lists from {(input, class): head}."""
    rows = [[None] * model.NUM_CLASSES for _ in range(ports)]
    for (i, cls), head in entries.items():
        rows[i][cls] = head
    return rows


def test_p5_paused_class_head_does_not_hold_other_classes():
    fill = model.Fill(4)
    zero = np.zeros((4, 4), int)
    blocked = np.zeros((4, model.NUM_CLASSES), bool)
    blocked[1, 3] = True
    head3 = _head(0b0110, slot=0, cls=3)
    head0 = _head(0b1000, slot=1, cls=0)
    # Class 3 at output 1 is paused: the class 3 head is nominated and sends
    # its copy to output 2 only, keeping output 1
    result = _fill_run(fill, [0, 1, 2, 3], zero, _class_heads({(0, 3): head3}), blocked=blocked)
    assert result['nominated'][0] == 3 and result['kind'][0] == model.GRANT_MULTICAST
    assert result['mc_class'][0] == 3 and result['copies'][0] == 0b0100
    assert result['free'][0] == 0 and list(fill.residual[0, 3]) == [0, 1, 0, 0]
    assert fill.nomination[0] == 3
    # A class 0 head arrives. The class 3 head is not ready and is passed
    # over, and from p(0) = 3 the order reaches class 0, which is delivered
    heads = _class_heads({(0, 3): head3, (0, 0): head0})
    result = _fill_run(fill, [0, 1, 2, 3], zero, heads, slot_count=2, blocked=blocked)
    assert result['nominated'][0] == 0 and result['passed_over'] == 1
    assert result['kind'][0] == model.GRANT_MULTICAST and result['mc_class'][0] == 0
    assert result['copies'][0] == 0b1000 and result['free'][0] == 1
    assert fill.nomination[0] == 1 and not fill.loaded[0, 0] and fill.loaded[0, 3]
    # With class 0 gone and output 1 still paused nothing is nominated and
    # p(0) stays
    heads = _class_heads({(0, 3): head3})
    result = _fill_run(fill, [0, 1, 2, 3], zero, heads, slot_count=3, blocked=blocked)
    assert result['nominated'][0] is None and result['kind'][0] == model.GRANT_NONE
    assert fill.nomination[0] == 1 and list(fill.residual[0, 3]) == [0, 1, 0, 0]
    # The pause ends: the class 3 head takes output 1 and leaves
    result = _fill_run(fill, [0, 1, 2, 3], zero, heads, slot_count=4)
    assert result['mc_class'][0] == 3 and result['copies'][0] == 0b0010
    assert result['free'][0] == 1 and fill.nomination[0] == 0


def test_p5_run_raises_xoff_of_the_paused_class_only():
    # Input 0 alternates single-cell multicast packets of class 3 to group 1
    # (outputs 1 and 2) and of class 0 to group 2 (output 3), while class 3
    # is paused at output 1 for the whole run
    slots = 200
    offered = [[{'cls': 3, 'group': 1, 'cont': 0} if slot % 2 == 0 else
                {'cls': 0, 'group': 2, 'cont': 0}] + [None] * 3 for slot in range(slots)]
    saved = model.make_arrivals
    model.make_arrivals = lambda *args, **kwargs: offered
    try:
        run = _scheduler_records(['--mode', 'sched', '--ports', '4', '--traffic', 'uniform',
                                  '--load', '0', '--slots', str(slots), '--seed', '1',
                                  '--groups', '1=6,2=8', '--block', f'1:3:0:{slots + 3}',
                                  '--event', '0:0:xoff_threshold0=10',
                                  '--event', '0:0:xoff_threshold3=10'])
    finally:
        model.make_arrivals = saved
    records = run['records']
    # Computation 0 sends the first class 3 head to output 2 only
    fill = records[0]['result']['fill']
    assert fill['mc_class'][0] == 3 and fill['copies'][0] == 0b0100 and not fill['free'][0]
    # Every class 0 cell is the head of its class at the end of its slot and
    # is delivered whole by the computation of that slot, with free
    for slot in range(1, slots, 2):
        fill = records[slot]['result']['fill']
        assert records[slot]['heads'][0][0]['slot'] == slot
        assert fill['mc_class'][0] == 0 and fill['copies'][0] == 0b1000 and fill['free'][0]
    # No other class 3 copy leaves, the class 3 queue grows by one cell every
    # two slots and only its XOFF rises
    assert all(record['result']['fill']['mc_class'][0] == 0 for record in records[1:])
    assert all(record['held'][0, 0] <= 1 and not record['xoff'][0, 0] for record in records)
    assert records[slots - 1]['held'][0, 3] == slots // 2
    rise = next(slot for slot, record in enumerate(records) if record['xoff'][0, 3])
    assert records[rise]['held'][0, 3] == 16 and rise == 30
    assert run['stats']['mc_free'] == slots // 2 and run['stats']['xoff_rises'] == 1


def test_nomination_passes_over_blocked_and_creditless_heads():
    fill = model.Fill(4)
    zero = np.zeros((4, 4), int)
    blocked = np.zeros((4, model.NUM_CLASSES), bool)
    blocked[2, 1] = True
    # Class 0 waits on output 1 without credit, class 1 on output 2 blocked
    # for class 1, class 2 holds output 2, class 3 holds outputs 1 and 3
    heads = _class_heads({(0, 0): _head(0b0010, cls=0), (0, 1): _head(0b0100, cls=1),
                          (0, 2): _head(0b0100, cls=2), (0, 3): _head(0b1010, cls=3)})
    credit = (64, 0, 64, 64)
    result = _fill_run(fill, [0, 1, 2, 3], zero, heads, credit=credit, blocked=blocked)
    assert result['nominated'][0] == 2 and result['passed_over'] == 2
    assert result['mc_class'][0] == 2 and result['copies'][0] == 0b0100 and result['free'][0]
    assert fill.nomination[0] == 3
    # Class 3 next: output 3 now, output 1 kept for later
    heads[0][2] = None
    result = _fill_run(fill, [0, 1, 2, 3], zero, heads, credit=credit, blocked=blocked)
    assert result['mc_class'][0] == 3 and result['copies'][0] == 0b1000
    assert not result['free'][0] and fill.nomination[0] == 3
    # Every head left waits on output 1 or on the blocked output 2
    result = _fill_run(fill, [0, 1, 2, 3], zero, heads, credit=credit, blocked=blocked)
    assert result['nominated'][0] is None and result['passed_over'] == 3
    assert result['kind'][0] == model.GRANT_NONE and fill.nomination[0] == 3
    # Credit at output 1 again: class 3 comes first from p(0) = 3, then class 0
    result = _fill_run(fill, [0, 1, 2, 3], zero, heads, blocked=blocked)
    assert result['mc_class'][0] == 3 and result['copies'][0] == 0b0010 and result['free'][0]
    assert fill.nomination[0] == 0
    heads[0][3] = None
    result = _fill_run(fill, [0, 1, 2, 3], zero, heads, blocked=blocked)
    assert result['mc_class'][0] == 0 and result['copies'][0] == 0b0010 and result['free'][0]
    assert fill.nomination[0] == 1


def test_nomination_pointer_stays_on_a_partly_served_head():
    fill = model.Fill(4)
    avail = np.zeros((4, 4), int)
    avail[2, 2] = 1
    heads = _class_heads({(0, 1): _head(0b0110, cls=1), (0, 2): _head(0b1000, cls=2)})
    # Input 2 keeps output 2, so the class 1 head gets output 1 only
    result = _fill_run(fill, [0, 1, 2, 3], avail, heads)
    assert result['grants'] == [None, None, 2, None]
    assert result['mc_class'][0] == 1 and result['copies'][0] == 0b0010
    assert not result['free'][0] and fill.nomination[0] == 1
    # Output 2 stays ready, so class 1 is nominated again, but the kept edge
    # takes output 2. The head is not aged and gets nothing, so p(0) passes it
    result = _fill_run(fill, [0, 1, 2, 3], avail, heads)
    assert result['nominated'][0] == 1 and result['kind'][0] == model.GRANT_NONE
    assert fill.nomination[0] == 2
    # Class 2 comes next and leaves, then class 1 from p(0) = 3
    result = _fill_run(fill, [0, 1, 2, 3], np.zeros((4, 4), int), heads)
    assert result['mc_class'][0] == 2 and result['copies'][0] == 0b1000 and result['free'][0]
    assert fill.nomination[0] == 3
    heads[0][2] = None
    result = _fill_run(fill, [0, 1, 2, 3], np.zeros((4, 4), int), heads)
    assert result['mc_class'][0] == 1 and result['copies'][0] == 0b0100 and result['free'][0]
    assert fill.nomination[0] == 2


def test_nomination_takes_the_oldest_old_head_first():
    fill = model.Fill(4)
    zero = np.zeros((4, 4), int)
    # p(0) = 0. Class 0 is young, classes 1 and 3 are old, class 3 the older
    heads = _class_heads({(0, 0): _head(0b0010, slot=1000, cls=0),
                          (0, 1): _head(0b0100, slot=100, cls=1),
                          (0, 3): _head(0b1000, slot=50, cls=3)})
    result = _fill_run(fill, [0, 1, 2, 3], zero, heads, slot_count=1010, mc_age_threshold=500)
    assert result['nominated'][0] == 3 and result['aged'] == 1
    assert result['mc_class'][0] == 3 and result['free'][0]
    assert fill.nomination[0] == 0
    # With class 3 gone, class 1 is the only old head and goes before class 0
    heads[0][3] = None
    result = _fill_run(fill, [0, 1, 2, 3], zero, heads, slot_count=1011, mc_age_threshold=500)
    assert result['nominated'][0] == 1 and result['mc_class'][0] == 1
    assert fill.nomination[0] == 2
    # Equal ages go by the order from p(0) = 2: class 2 before class 0
    heads = _class_heads({(0, 0): _head(0b0010, slot=0, cls=0),
                          (0, 2): _head(0b0100, slot=0, cls=2)})
    result = _fill_run(fill, [0, 1, 2, 3], zero, heads, slot_count=600, mc_age_threshold=500)
    assert result['nominated'][0] == 2


def test_old_head_ready_in_odd_slots_is_not_starved():
    # Class 2 is blocked at output 3 in even computations. Classes 0 and 1
    # always hold a fresh head, so by the pointer alone class 2 would be
    # skipped for ever; once old it is nominated the first time it is ready
    fill = model.Fill(4)
    zero = np.zeros((4, 4), int)
    served = None
    for k in range(40):
        heads = _class_heads({(0, 0): _head(0b0010, slot=k, cls=0),
                              (0, 1): _head(0b0100, slot=k, cls=1),
                              (0, 2): _head(0b1000, slot=0, cls=2)})
        blocked = np.zeros((4, model.NUM_CLASSES), bool)
        blocked[3, 2] = (k % 2 == 0)
        result = _fill_run(fill, [0, 1, 2, 3], zero, heads, slot_count=k,
                           blocked=blocked, mc_age_threshold=10)
        if result['mc_class'][0] == 2 and result['free'][0]:
            served = k
            break
    assert served is not None and 10 <= served <= 11


def test_release_of_a_nominated_head_with_empty_residual():
    fill = model.Fill(4)
    avail = np.zeros((4, 4), int)
    avail[0, 0] = 1
    heads = _class_heads({(0, 0): _head(0b1000, cls=0), (0, 2): _head(0b0010, cls=2)})
    # Output 1 disabled empties the class 2 residual, but class 0 comes
    # first from p(0) = 0 and takes output 3 instead of the edge (0, 0)
    result = _fill_run(fill, [0, 1, 2, 3], np.zeros((4, 4), int), heads, out_en=0b1101)
    assert result['mc_class'][0] == 0 and result['copies'][0] == 0b1000 and result['free'][0]
    assert not fill.residual[0, 2].any() and fill.loaded[0, 2] and fill.nomination[0] == 1
    # Output 1 enabled again stays dropped. The class 2 head is nominated
    # with an empty residual and released, without the open edge (0, 0)
    heads[0][0] = None
    result = _fill_run(fill, [0, 1, 2, 3], avail, heads)
    assert result['nominated'][0] == 2 and result['kind'][0] == model.GRANT_RELEASE
    assert result['mc_class'][0] == 2 and result['grants'][0] is None
    assert result['free'][0] == 0 and result['copies'][0] == 0 and result['preempted'] == 1
    assert not fill.loaded[0, 2] and fill.nomination[0] == 3
    # Grants that are not multicast or release carry class 0
    assert result['mc_class'][1:] == [0, 0, 0]


def test_input_disable_clears_every_class():
    fill = model.Fill(4)
    zero = np.zeros((4, 4), int)
    heads = _class_heads({(0, 0): _head(0b0110, slot=0, cls=0),
                          (0, 3): _head(0b0010, slot=0, cls=3)})
    # Output 1 without credit: class 0 sends to output 2, class 3 waits, and
    # both ages reach the limit and are held
    result = _fill_run(fill, [0, 1, 2, 3], zero, heads, credit=(64, 0, 64, 64),
                       slot_count=65535)
    assert result['mc_class'][0] == 0 and result['copies'][0] == 0b0100
    assert list(fill.loaded[0]) == [1, 0, 0, 1] and list(fill.age_held[0]) == [1, 0, 0, 1]
    assert fill.nomination[0] == 0
    # Input 0 inactive: no grant, and every residual, loaded and held age flag
    # of the input is cleared while its heads are still shown
    result = _fill_run(fill, [0, 1, 2, 3], zero, heads, slot_count=65536, in_en=0b1110)
    assert result['kind'][0] == model.GRANT_NONE and result['nominated'][0] is None
    assert not fill.residual[0].any() and not fill.loaded[0].any() and not fill.age_held[0].any()
    assert fill.nomination[0] == 0
    # Enabled again, the heads presented then load their whole fanouts and
    # age from their own timestamps, 1 below the threshold of 2
    heads = _class_heads({(0, 0): _head(0b0110, slot=65536, cls=0),
                          (0, 3): _head(0b0010, slot=65536, cls=3)})
    result = _fill_run(fill, [0, 1, 2, 3], zero, heads, credit=(64, 0, 64, 64),
                       slot_count=65537, mc_age_threshold=2)
    assert result['aged'] == 0 and not fill.age_held[0].any()
    assert list(fill.residual[0, 0]) == [0, 1, 0, 0] and list(fill.residual[0, 3]) == [0, 1, 0, 0]
    assert result['mc_class'][0] == 0 and result['copies'][0] == 0b0100


def test_head_latches_group_table_written_up_to_phase_5():
    offered = [[None] * 4 for _ in range(20)]
    offered[10][0] = {'cls': 2, 'group': 1, 'cont': 0}
    saved = model.make_arrivals
    model.make_arrivals = lambda *args, **kwargs: offered
    fanouts = {}
    try:
        for phase in (5, 6, 7):
            run = _scheduler_records(['--mode', 'sched', '--ports', '4', '--traffic', 'uniform',
                                      '--load', '0', '--slots', '20', '--seed', '1',
                                      '--groups', '1=6', '--event', f'10:{phase}:group1=9'])
            fanouts[phase] = run['records'][10]['heads'][0][2]['fanout']
    finally:
        model.make_arrivals = saved
    assert fanouts == {5: 0b1001, 6: 0b0110, 7: 0b0110}


# =============================================================================
# Priority flow control at the top level
# =============================================================================


def _pfc_words(folder, ports):
    words = _words(folder, 'pfc.hex')
    assert len(words) == 6 + 3 * ports
    return words


def test_top_pause_keeps_every_packet_and_writes_schedule():
    base = ['--mode', 'top', '--ports', '16', '--traffic', 'uniform', '--load', '0.7',
            '--slots', '1500', '--seed', '61', '--lengths', 'imix']
    plain = _run(base)
    paused = _run(base + ['--pause', '5:2:300:900', '--pause', '5:2:850:1000',
                          '--pause', '9:0:0:40'])
    # Lossless: pause changes no expected packet, order or stimulus
    for name in ('stim.hex', 'expect.hex'):
        assert _words(plain, name) == _words(paused, name)
    pauses = _words(paused, 'pause.hex')
    decoded = [(w & MASK, (w >> 32) & 0xFF, w >> 40) for w in pauses]
    assert decoded == [(0, 9, 0x1), (320, 9, 0x0), (2400, 5, 0x4), (8000, 5, 0x0)]
    words = _pfc_words(paused, 16)
    assert words[0] == (1 << 5) | (1 << 9)
    assert words[1] & 0xFF == model.CLASS_LIMIT_RESET
    assert (words[1] >> 32) & 0xFFFF == model.PAUSE_BOUND_CYCLES
    paused_slots = words[6 + 16 + 2 * 5]
    assert paused_slots & MASK == 698 and paused_slots >> 32 == 702
    assert words[6 + 16 + 2 * 4] == 0
    regs = _words(paused, 'regs.hex')
    assert (model.ADDR_PAUSE_ENABLE_LO | (0x220 << 32)) in regs
    assert _words(plain, 'pause.hex') == [] and _pfc_words(plain, 16)[0] == 0
    # Reset thresholds of the small build, and the rule's limit
    assert words[2] == 0x0040004000400040 and words[3] == 0x0020002000200020
    assert model.CLASS_LIMIT_MAX == 16 and 3 * (16 + model.PFC_K) + model.PFC_R <= 64
    assert 3 * (17 + model.PFC_K) + model.PFC_R > 64


MASK = 0xFFFFFFFF


def test_top_pause_enable_and_registers():
    folder = _run(['--mode', 'top', '--ports', '16', '--traffic', 'uniform', '--load', '0.3',
                   '--slots', '600', '--seed', '5', '--lengths', 'imix', '--classes', '0',
                   '--pause', '3:1:100:200', '--pause-enable', '0', '--class-limit', '40',
                   '--xoff-threshold', '2:300', '--xon-threshold', '2:200',
                   '--xoff-threshold', '0:2000', '--watchdog', '50'])
    words = _pfc_words(folder, 16)
    # The class limit register stores at most the rule's maximum, and at least 1
    assert words[0] == 0 and words[1] & 0xFF == model.CLASS_LIMIT_MAX
    assert [model.stored_limit(v) for v in (0, 1, 9, 16, 17, 0x80, 0x85)] == [1, 1, 9, 16, 16, 1, 5]
    assert (words[2] >> 32) & 0x7FF == 300 and (words[3] >> 32) & 0x7FF == 200
    assert words[4] == 50
    # A pause of a disabled output is never seen
    assert words[6 + 16 + 6] == 0 and (words[6 + 3] >> 32) == 0
    regs = _words(folder, 'regs.hex')
    for address, value in ((model.ADDR_CLASS_LIMIT, 40), (model.ADDR_WATCHDOG_SLOTS, 50),
                           (model.ADDR_XOFF_THRESHOLD + 16, 300),
                           (model.ADDR_XON_THRESHOLD + 16, 200)):
        assert address | (value << 32) in regs
    # Class 0 only, and fewer cells per input than its XOFF threshold: XOFF never rises
    assert all(words[6 + 16 + 2 * p + 1] == 0 for p in range(16))
    folder = _run(['--mode', 'top', '--ports', '16', '--traffic', 'uniform', '--load', '0.3',
                   '--slots', '600', '--seed', '5', '--lengths', 'imix', '--classes', '0',
                   '--pause', '3:1:100:200'])
    words = _pfc_words(folder, 16)
    assert all(words[6 + 16 + 2 * p + 1] == MASK << 32 for p in range(16))


def test_top_watchdog_expectations():
    folder = _run(['--mode', 'top', '--ports', '16', '--traffic', 'uniform', '--load', '0.5',
                   '--slots', '8000', '--seed', '69', '--lengths', 'imix', '--watchdog', '1000',
                   '--pause', '2:0:2000:4000', '--pause', '9:3:5000:5500',
                   '--pause', '9:3:6000:6900', '--pause', '11:1:100:1100'])
    words = _pfc_words(folder, 16)
    must = [(words[6 + p] >> 32) & 0xF for p in range(16)]
    may = [(words[6 + p] >> 36) & 0xF for p in range(16)]
    assert must[2] == 1 and may[2] == 1
    assert must[9] == 0 and may[9] == 0
    assert must[11] == 0 and may[11] == 2
    assert sum(must) == 1


def test_top_cell_flows_and_class_destinations():
    folder = _run(['--mode', 'top', '--ports', '16', '--traffic', 'flows', '--slots', '4000',
                   '--seed', '63', '--lengths', 'fixed:240',
                   '--cell-flow', '0:2:1:0.65:0:157', '--cell-flow', '0:2:0:0.3333',
                   '--cell-flow', '1:2:0:0.5', '--pause', '2:1:0:4000'])
    stim = _words(folder, 'stim.hex')
    ports = [(w >> 32) & 0xFF for w in stim]
    tuser = [(w >> 16) & 0xFFFF for w in stim]
    assert set(ports) == {0, 1} and all(t & 0x3F == 2 for t in tuser)
    blocked = sum(1 for p, t in zip(ports, tuser) if p == 0 and (t >> 6) & 3 == 1)
    assert 85 <= blocked <= 115, blocked
    trickle = sum(1 for p, t in zip(ports, tuser) if p == 0 and (t >> 6) & 3 == 0)
    steady = sum(1 for p in ports if p == 1)
    assert abs(trickle / steady - 0.3333 / 0.5) < 0.1
    # Packets of one class sent to one output by every input
    folder = _run(['--mode', 'top', '--ports', '16', '--traffic', 'uniform', '--load', '0.2',
                   '--slots', '600', '--seed', '62', '--lengths', 'imix', '--class-dest', '1:3'])
    for word in _words(folder, 'stim.hex'):
        user = (word >> 16) & 0xFFFF
        if (user >> 6) & 3 == 1:
            assert user & 0x3F == 3


def test_top_null_cells_from_pause_rises_and_class_limit():
    folder = _run(['--mode', 'top', '--ports', '16', '--traffic', 'uniform', '--load', '0.05',
                   '--slots', '120', '--seed', '8', '--lengths', 'fixed:64', '--classes', '2',
                   '--inputs', '0,1',
                   '--pause', '4:2:10:20', '--pause', '4:1:30:40', '--pause', '4:2:60:61',
                   '--pause', '7:0:5:100', '--pause-enable', '0x0010'])
    counters = _counters(folder, 16)
    words = _pfc_words(folder, 16)
    busy = [p for p in range(16) if words[6 + p] & MASK == MASK]
    # Few cells per output: only the class limit of a busy output leaves the count open
    assert 4 not in busy and 7 not in busy
    for p in range(16):
        nulls = counters[p]['TX_NULL_CELLS']
        if p in busy:
            assert nulls == (0, MASK)
        elif p == 4:
            assert nulls == (0, 3 * model.NULLS_PER_RISE)
        else:
            # Output 7 is paused without its enable
            assert nulls == (0, 0), (p, nulls)


# =============================================================================
# Congestion marking
# =============================================================================


def _mark_config(enable=0xF, queue=(16, 64, 0x555), held=(64, 256, 0x155), cls=0):
    config = dict(model.RESET_CONFIG)
    config['mark_enable'] = enable
    config[f'mark_queue_limits{cls}'] = queue[0] | (queue[1] << 16)
    config[f'mark_queue_slope{cls}'] = queue[2]
    config[f'mark_class_limits{cls}'] = held[0] | (held[1] << 16)
    config[f'mark_class_slope{cls}'] = held[2]
    return config


def test_mark_lfsr_step_period_and_sixteen_steps():
    # f = s[15] ^ s[14] ^ s[12] ^ s[3] = 1 ^ 0 ^ 0 ^ 0 for 0xACE1
    lfsr = model.Lfsr(16, 0xACE1)
    lfsr.step()
    assert lfsr.state == 0x59C3
    lfsr = model.Lfsr(16, 1)
    period = 0
    while True:
        lfsr.step()
        period += 1
        if lfsr.state == 1 or period > 1 << 16:
            break
    assert period == 65535, period

    # Sixteen single steps per slot, and every nonzero state once per period
    low, high = model.MARK_STEP_LOW.tolist(), model.MARK_STEP_HIGH.tolist()
    for start in (1, 0xACE1, 0x8000, 0xFFFF, 0x1234):
        single = model.Lfsr(16, start)
        single.step(16)
        lfsrs = model.MarkLfsrs(1, 0)
        lfsrs.state[:] = start
        lfsrs.advance()
        assert int(lfsrs.state[0]) == single.state == low[start & 0xFF] ^ high[start >> 8]
    state, seen = 1, set()
    for _ in range(65535):
        state = low[state & 0xFF] ^ high[state >> 8]
        seen.add(state)
    assert state == 1 and len(seen) == 65535 and 0 not in seen
    print(f'    marking LFSR period {period}, 16-step period {len(seen)}')


def test_mark_seed_rule_and_zero_seed():
    assert model.mark_seed_state(0xACE1, 0) == 0xACE1 ^ 0x9E37 == 0x32D6
    assert model.mark_seed_state(0xACE1, 3) == 0xACE1 ^ ((0x9E37 * 4) & 0xFFFF)
    # u = 0 sets bit 0: MARK_SEED equal to the input's multiple of 0x9E37
    assert model.mark_seed_state(0x9E37, 0) == 1
    assert model.mark_seed_state((0x9E37 * 2) & 0xFFFF, 1) == 1
    assert model.mark_seed_state(0x9E37, 1) == 0x9E37 ^ 0x3C6E
    # Only bits [15:0] of MARK_SEED count
    assert model.mark_seed_state(0x5ACE1, 2) == model.mark_seed_state(0xACE1, 2)


def test_mark_draws_of_a_run_follow_reset_seed_and_seed_load():
    # r(i, 0) is the seed state of the reset MARK_SEED; a SEED_LOAD in slot 60
    # loads the MARK_SEED written in slot 50 at the end of slot 60. An enable
    # written in phase 7 of slot 78 is seen by the decisions of slot 78.
    run = _scheduler_records(['--mode', 'sched', '--ports', '4', '--traffic', 'uniform',
                              '--load', '0.9', '--slots', '120', '--seed', '3',
                              '--mark-queue', '0:1:1:0',
                              '--event', '50:2:mark_seed=9e37', '--event', '60:7:seed_load=1',
                              '--event', '78:7:mark_enable=1'])
    low, high = model.MARK_STEP_LOW.tolist(), model.MARK_STEP_HIGH.tolist()
    expected = {}
    for i in range(4):
        state = model.mark_seed_state(0xACE1, i)
        for slot in range(120):
            expected[(slot, i)] = state
            state = model.mark_seed_state(0x9E37, i) if slot == 60 \
                else low[state & 0xFF] ^ high[state >> 8]
    marks = run['marks']
    assert len(marks) > 300 and {d.slot for d in marks} >= {1, 61, 62, 78}
    for decision in marks:
        assert decision.r == expected[(decision.slot, decision.input)], decision
        assert decision.mark == (decision.cls == 0 and decision.slot >= 78), decision
    assert expected[(61, 0)] == 1 and all(d.r != 0 for d in marks)
    assert any(d.mark for d in marks if d.slot == 78)

    # A seed given on the command line is loaded before slot 0
    run = _scheduler_records(['--mode', 'sched', '--ports', '4', '--traffic', 'uniform',
                              '--load', '0.9', '--slots', '8', '--seed', '3',
                              '--mark-seed', '1234'])
    for decision in run['marks']:
        state = model.mark_seed_state(0x1234, decision.input)
        for _ in range(decision.slot):
            state = low[state & 0xFF] ^ high[state >> 8]
        assert decision.r == state
    assert run['marks']


def test_mark_rule_ends_with_free_values():
    rng = random.Random(14)
    counts = {'disabled': 0, 'below': 0, 'at_max': 0, 'inverted': 0, 'step': 0, 'wide': 0}
    for _ in range(20000):
        queue = (rng.choice([0, 1, 2, rng.randrange(2048)]), rng.choice([0, 1, rng.randrange(2048)]),
                 rng.choice([0, 1, 0xFFFF, rng.randrange(1 << 16)]))
        held = (rng.randrange(2048), rng.randrange(2048), rng.randrange(1 << 16))
        if rng.random() < 0.2:
            queue = (queue[0], queue[0], queue[2])
        enable = rng.choice([0, 0xF, 0x4, 0xB])
        enabled = (enable >> 2) & 1
        config = _mark_config(enable, queue, held, cls=2)
        q, n = rng.randrange(2048), rng.randrange(2048)
        if rng.random() < 0.5:
            q = min(2047, max(0, queue[rng.randrange(2)] + rng.randrange(-2, 3)))
        r = rng.randrange(1, 1 << 16)
        mark, by_queue, by_class = model.mark_decision(config, 2, q, n, r)
        if not enabled:
            assert not mark
            counts['disabled'] += 1
        if q < min(queue[:2]) and n < min(held[:2]):
            assert not mark and not by_queue and not by_class
            counts['below'] += 1
        if enabled and (q >= queue[1] or n >= held[1]):
            assert mark
            counts['at_max'] += 1
        if queue[1] < queue[0]:
            # The ramp never decides: the trigger is the step at MAX alone
            assert by_queue == (q >= queue[1])
            counts['inverted'] += 1
        if queue[0] == queue[1]:
            assert by_queue == (q >= queue[1])
            counts['step'] += 1
        if queue[0] <= q < queue[1] and (q - queue[0]) * queue[2] >= 1 << 16:
            assert by_queue
            counts['wide'] += 1
        if queue[2] == 0:
            assert by_queue == (q >= queue[1])
    assert min(counts.values()) > 50, counts

    # The review's case: MIN 8, MAX 4, q 5 marks when enabled and never when not
    config = _mark_config(0x1, (8, 4, 0x1000), (2047, 2047, 0))
    assert model.mark_decision(config, 0, 5, 1, 0xFFFF) == (True, True, False)
    config['mark_enable'] = 0
    assert model.mark_decision(config, 0, 5, 1, 1)[0] is False
    # Register fields: MIN [10:0], MAX [26:16], S [15:0], enable [3:0]
    assert model.mark_register_value('mark_queue_limits1', 0xFFFFFFFF) == 0x07FF07FF
    assert model.mark_register_value('mark_class_slope3', 0xFFFFFFFF) == 0xFFFF
    assert model.mark_register_value('mark_enable', 0xFFFFFFFF) == 0xF
    assert model.mark_limits(model.RESET_CONFIG, 2) == [(16, 64, 0x555), (64, 256, 0x155)]
    print(f'    rule cases {counts}')


def test_mark_outcome_classes_hold_for_every_depth():
    # 'always' must mark at the largest r and 'never' must not mark at the
    # smallest, which is 1, for every depth from 1 to NUM_CELLS
    rng = random.Random(5)
    cells = 512
    depths = np.arange(1, cells + 1)
    seen = set()
    cases = [(0, 0, 0), (5, 1, 0), (0, 1, 9), (513, 600, 7), (600, 513, 1), (3, 513, 0),
             (3, 512, 0), (0, 2, 0xFFFF), (512, 513, 0xFFFF), (511, 513, 1), (510, 513, 1)]
    cases += [(rng.randrange(2048), rng.randrange(2048), rng.randrange(1 << 16))
              for _ in range(200)]
    for low, high, slope in cases:
        outcome = model.trigger_outcome(low, high, slope, cells)
        seen.add(outcome)
        fires_late = [model.mark_trigger(int(d), low, high, slope, 0xFFFF) for d in depths]
        fires_early = [model.mark_trigger(int(d), low, high, slope, 1) for d in depths]
        if outcome == 'always':
            assert all(fires_late), (low, high, slope)
        elif outcome == 'never':
            assert not any(fires_early), (low, high, slope)
        else:
            assert any(fires_early) and not all(fires_late), (low, high, slope)
    assert seen == {'always', 'never', 'maybe'}
    config = _mark_config(0x5, (2047, 1, 0), (2047, 2047, 0), cls=0)
    config = dict(config, mark_class_limits2=600 | (513 << 16), mark_queue_limits2=700 | (700 << 16))
    assert [model.mark_expectation(config, c, cells) for c in range(4)] == [1, 0, 0, 0]
    config['mark_queue_slope2'] = 0
    config['mark_queue_limits2'] = 3 | (513 << 16)
    assert model.mark_expectation(config, 2, cells) == 0
    config['mark_queue_slope2'] = 1
    assert model.mark_expectation(config, 2, cells) == 2


def test_mark_consecutive_cells_at_a_fixed_depth():
    # Ramp MIN 10, S 1024, depth 14: a cell is marked when r < 4,096. One cell
    # per slot over a full period sees every nonzero r once.
    config = _mark_config(0x1, (10, 2047, 1024), (2047, 2047, 0))
    low, high = model.MARK_STEP_LOW.tolist(), model.MARK_STEP_HIGH.tolist()
    results = {}
    for name, steps in (('16 steps', 16), ('1 step', 1)):
        state = model.mark_seed_state(0xACE1, 0)
        marks = []
        for _ in range(65535):
            marks.append(model.mark_decision(config, 0, 14, 1, state)[0])
            if steps == 16:
                state = low[state & 0xFF] ^ high[state >> 8]
            else:
                lfsr = model.Lfsr(16, state)
                lfsr.step()
                state = lfsr.state
        marked = sum(marks)
        after = sum(1 for a, b in zip(marks, marks[1:] + marks[:1]) if a and b)
        results[name] = (marked / len(marks), after / marked)
        print(f'    {name} per slot: marked {marked / len(marks):.4f}, '
              f'marked after a marked cell {after / marked:.4f}')
    probability = 4095 / 65535
    assert results['16 steps'][0] == probability == results['1 step'][0]
    assert abs(results['16 steps'][1] - probability) < 0.02
    # One step per slot: r < 4,096 is followed by r < 4,096 when r < 2,048
    assert results['1 step'][1] == 2047 / 4095


def _mark_run(argv):
    args = model.build_parser().parse_args(argv)
    return model.run_scheduler(args, args.ports, args.slots, np.random.default_rng(args.seed))


def test_mark_depths_are_the_queues_after_the_slot_update():
    # Without flushes the queue after the update of slot s is the decided
    # cell and every cell of the queue enqueued after it up to slot s, and the
    # class count is the cells taken less those that left by slot s
    ports, slots = 4, 300
    run = _mark_run(['--mode', 'sched', '--ports', '4', '--traffic', 'uniform', '--load', '0.95',
                     '--slots', str(slots), '--seed', '8', '--stall-prob', '0.35',
                     '--mcast-rate', '0.2', '--mcast-cells', '3', '--groups', '1=6,2=f,3=9',
                     '--mark-enable', 'f', '--mark-queue', '1:2:9:6000',
                     '--mark-class', '2:8:40:3000'])
    records = run['records']
    taken = {}
    departed = {}
    for s, record in enumerate(records):
        for i in range(ports):
            cell = record['arrivals'][i]
            if cell is None:
                continue
            if isinstance(cell, dict):
                taken.setdefault((i, 'm', cell['cls']), []).append(s)
            else:
                taken.setdefault((i, cell[0], cell[1]), []).append(s)
    for s, record in enumerate(records):
        for i in range(ports):
            pick = record['picks'][i]
            if pick is not None and pick[1] is not None and s + 1 < slots:
                departed.setdefault((i, pick[1]), []).append(s + 1)
            kind = record['grant_kind'][i]
            if kind == model.GRANT_RELEASE or (kind == model.GRANT_MULTICAST
                                               and record['grant_free'][i]):
                departed.setdefault((i, record['grant_class'][i]), []).append(s)
    unicast = multicast = marked = 0
    decided = set()
    heads = {}
    for d in run['marks']:
        queue = (d.input, 'm', d.cls) if d.kind == model.MULTICAST else (d.input, d.output, d.cls)
        assert d.q == sum(1 for t in taken[queue] if d.enqueued <= t <= d.slot), d
        held = sum(1 for key, times in taken.items() if key[0] == d.input and key[2] == d.cls
                   for t in times if t <= d.slot)
        held -= sum(1 for t in departed.get((d.input, d.cls), []) if t <= d.slot)
        assert d.n == held, (d, held)
        assert (queue, d.enqueued) not in decided, d
        decided.add((queue, d.enqueued))
        assert d.mark == (d.by_queue or d.by_class)
        if d.kind == model.MULTICAST:
            heads.setdefault(queue, []).append(d.enqueued)
        unicast += d.kind == model.UNICAST
        multicast += d.kind == model.MULTICAST
        marked += d.mark
    # Multicast cells are decided once each, in queue order, as they become heads
    for queue, enqueued in heads.items():
        assert enqueued == taken[queue][:len(enqueued)], queue
    assert list(run['marked_cells']) == [sum(d.mark for d in run['marks'] if d.input == i)
                                         for i in range(ports)]
    assert unicast > 400 and multicast > 60 and marked > 30
    print(f'    {unicast} unicast and {multicast} multicast decisions, {marked} marked')


def test_mark_cell_enqueued_in_the_slot_of_its_grant_counts_in_q():
    # P joins in slot 0 and its grant, from computation 0, is presented in
    # slot 1, the slot in which X joins the same queue. With a step at two
    # cells P is marked only because q counts X.
    run = _mark_run(['--mode', 'sched', '--ports', '4', '--traffic', 'flows', '--slots', '12',
                     '--seed', '1', '--cell-flow', '0:1:0:1.0:0:1', '--cell-flow', '0:1:0:1.0:1:2',
                     '--mark-enable', '1', '--mark-queue', '0:2:2:0',
                     '--mark-class', '0:2047:2047:0'])
    first, second = run['marks']
    assert (first.slot, first.input, first.output, first.enqueued) == (1, 0, 1, 0)
    assert (first.q, first.n, first.mark, first.by_queue) == (2, 2, True, True)
    assert (second.enqueued, second.q, second.mark) == (1, 1, False)
    assert second.slot > 1

    # X joins class 0 in slot 1 and is itself picked by the grant that the
    # class-1 cell Y of slot 0 brought: the pick sees X, and q counts it
    run = _mark_run(['--mode', 'sched', '--ports', '4', '--traffic', 'flows', '--slots', '12',
                     '--seed', '1', '--cell-flow', '0:1:1:1.0:0:1', '--cell-flow', '0:1:0:1.0:1:2',
                     '--mark-enable', '3', '--mark-queue', '0:1:1:0'])
    first, second = run['marks']
    assert (first.slot, first.cls, first.enqueued, first.q, first.n) == (1, 0, 1, 1, 1)
    assert first.mark and not second.mark
    assert (second.slot, second.cls, second.enqueued, second.q, second.n) == (2, 1, 0, 1, 1)
    print(f'    {first}')


def _trigger_split(decisions):
    marked = [d for d in decisions if d.mark]
    return (len(decisions), len(marked), sum(d.by_queue for d in marked),
            sum(d.by_class for d in marked), max((d.q for d in decisions), default=0),
            max((d.n for d in decisions), default=0))


def test_mark_spread_traffic_marks_by_class_depth():
    # Every input sends class 0 to every output and the sinks take half the
    # slots. The class count grows past its ramp while no VOQ reaches the step.
    run = _mark_run(['--mode', 'sched', '--ports', '16', '--traffic', 'uniform', '--load', '0.9',
                     '--slots', '400', '--seed', '21', '--classes', '0', '--stall-prob', '0.5',
                     '--searchers', '0', '--greedy', '0', '--mark-enable', '1',
                     '--mark-queue', '0:24:24:0', '--mark-class', '0:32:128:512'])
    total, marked, by_queue, by_class, deepest, held = _trigger_split(run['marks'])
    print(f'    spread: {total} decisions, {marked} marked, {by_queue} by the queue '
          f'trigger, {by_class} by the class trigger, deepest VOQ {deepest}, class count {held}')
    assert by_queue == 0 and deepest < 24 and held > 64
    assert by_class == marked > 200


def test_mark_victim_output_marked_by_class_depth_only():
    # Input 0 sends half its cells to output 1, which inputs 1 and 2 also
    # load, and half to output 2, which nobody else uses. Output 2's queue
    # stays short, so its cells are marked by input 0's class count alone.
    run = _mark_run(['--mode', 'sched', '--ports', '4', '--traffic', 'flows', '--slots', '600',
                     '--seed', '22', '--cell-flow', '0:1:0:0.45', '--cell-flow', '0:2:0:0.45',
                     '--cell-flow', '1:1:0:0.6', '--cell-flow', '2:1:0:0.6',
                     '--searchers', '0', '--greedy', '0', '--mark-enable', '1',
                     '--mark-queue', '0:8:24:2048', '--mark-class', '0:16:64:1024'])
    idle = [d for d in run['marks'] if d.input == 0 and d.output == 2]
    congested = [d for d in run['marks'] if d.input == 0 and d.output == 1]
    total, marked, by_queue, by_class, deepest, held = _trigger_split(idle)
    print(f'    idle output: {total} decisions, {marked} marked, {by_queue} by the queue '
          f'trigger, {by_class} by the class trigger, deepest VOQ {deepest}, class count {held}')
    busy = _trigger_split(congested)
    print(f'    congested output: {busy[0]} decisions, {busy[1]} marked, {busy[2]} by the '
          f'queue trigger, deepest VOQ {busy[4]}')
    assert by_queue == 0 and deepest < 8 and marked == by_class and marked > 0.5 * total
    assert busy[2] > 0.5 * busy[0] and busy[4] > 100


def test_mark_changes_no_scheduler_vector():
    base = ['--mode', 'sched', '--ports', '4', '--traffic', 'uniform', '--load', '0.9',
            '--slots', '200', '--seed', '12', '--stall-prob', '0.2', '--mcast-rate', '0.1',
            '--mcast-cells', '2', '--groups', '1=6,2=f']
    plain = _run(base)
    marked = _run(base + ['--mark-enable', 'f', '--mark-queue', '0:1:1:0', '--mark-seed', '77',
                          '--event', '100:3:mark_class_limits1=00050002'])
    names = sorted(os.listdir(plain))
    assert names == sorted(os.listdir(marked)) and 'qevt.hex' in names
    for name in names:
        with open(os.path.join(plain, name)) as first, open(os.path.join(marked, name)) as second:
            assert first.read() == second.read(), name

def _expect_fields(word):
    tid = (word >> 32) & 0x1FF
    return {'out': (word >> 24) & 0xFF, 'cls': (tid >> 6) & 3, 'source': tid & 0x3F,
            'maybe': (word >> 17) & 1, 'cut': (word >> 18) & 1, 'mark': (word >> 19) & 3,
            'n': word >> 48}


TOP_MARK_BASE = ['--mode', 'top', '--ports', '16', '--traffic', 'uniform', '--load', '0.6',
                 '--slots', '300', '--seed', '33', '--lengths', 'imix', '--mcast-rate', '0.1',
                 '--mcast-groups', '0,1', '--group', '0:0x00ff', '--group', '1:0x8421',
                 '--format-error-rate', '0.03']


def test_top_marks_off_leave_files_unmarked():
    folder = _run(TOP_MARK_BASE)
    expect = _words(folder, 'expect.hex')
    assert all(_expect_fields(w)['mark'] == 0 for w in expect)
    assert len(_words(folder, 'mark_cells.hex')) == len(expect) > 500
    assert _words(folder, 'mark_counters.hex') == [0] * 32
    assert not any((w & 0xFFFF) in model.MARK_ADDRESSES or w & 0xFFFF == model.ADDR_CONTROL
                   for w in _words(folder, 'regs.hex'))


def test_top_mark_expectation_per_class_and_registers():
    folder = _run(TOP_MARK_BASE + ['--mark-enable', '7', '--mark-queue', '0:5:1:0',
                                   '--mark-queue', '1:513:600:0', '--mark-class', '1:600:513:9',
                                   '--mark-class', '2:40:200:300', '--mark-seed', 'beef'])
    fields = [_expect_fields(w) for w in _words(folder, 'expect.hex')]
    assert {f['cls']: f['mark'] for f in fields} == {0: 1, 1: 0, 2: 2, 3: 0}
    regs = _words(folder, 'regs.hex')
    assert [(w & MASK, w >> 32) for w in regs[-11:]] == [
        (0xC0, 5 | (1 << 16)), (0xC4, 0), (0xD0, 513 | (600 << 16)), (0xD4, 0),
        (0xD8, 600 | (513 << 16)), (0xDC, 9), (0xE8, 40 | (200 << 16)), (0xEC, 300),
        (0xA4, 0xBEEF), (0x08, 1), (0xA0, 7)]
    counters = _words(folder, 'mark_counters.hex')
    for out in range(16):
        sent = [f for f in fields if f['out'] == out]
        sure = sum(1 for f in sent if f['mark'] == 1 and not f['maybe'] and not f['cut'])
        possible = sum(1 for f in sent if f['mark'])
        assert counters[2 * out + 1] == sure | (possible << 32), out
    assert all(counters[2 * p] & MASK <= counters[2 * p] >> 32 for p in range(16))
    assert sum(counters[2 * p] & MASK for p in range(16)) > 100


def test_top_certain_marks_match_cell_and_packet_counters():
    folder = _run(TOP_MARK_BASE + ['--mark-enable', 'f']
                  + [f'--mark-class={c}:0:1:0' for c in range(4)])
    counters = _counters(folder, 16)
    marks = _words(folder, 'mark_counters.hex')
    copies = [0] * 16
    for word in _words(folder, 'expect.hex'):
        fields = _expect_fields(word)
        assert fields['mark'] == 1
        copies[fields['out']] += 1
    for p in range(16):
        assert (marks[2 * p] & MASK, marks[2 * p] >> 32) == counters[p]['RX_CELLS'], p
        sure = counters[p]['TX_PACKETS'][0] + counters[p]['TX_ERRORS'][0]
        assert (marks[2 * p + 1] & MASK, marks[2 * p + 1] >> 32) == (sure, copies[p]), p


def test_top_first_byte_cells():
    # 100-byte packets of one flow: packet n starts at payload byte 100 n of
    # the flow, and no cell reaches four ends
    folder = _run(['--mode', 'top', '--ports', '16', '--traffic', 'flows', '--slots', '100',
                   '--seed', '4', '--lengths', 'fixed:100', '--cell-flow', '3:9:2:0.5'])
    expect = _words(folder, 'expect.hex')
    cells = _words(folder, 'mark_cells.hex')
    assert len(expect) > 50
    for word, cell in zip(expect, cells):
        n = word >> 48
        assert cell == (3 << 32) | (100 * n // 240), (n, cell)

    # Copies of one multicast packet name one cell; one input's packets name
    # cells in order
    folder = _run(TOP_MARK_BASE)
    first = {}
    for word, cell in zip(_words(folder, 'expect.hex'), _words(folder, 'mark_cells.hex')):
        fields = _expect_fields(word)
        assert cell >> 32 == fields['source']
        assert first.setdefault((fields['source'], fields['n']), cell) == cell
    shared = 0
    for source in range(16):
        order = [first[key] for key in sorted(first) if key[0] == source]
        assert order == sorted(order)
        shared += len(order) - len(set(order))
    assert shared > 10


def test_top_mark_writes_under_traffic():
    base = TOP_MARK_BASE + ['--mark-enable', '3', '--mark-queue', '0:0:1:0',
                            '--mark-queue', '1:700:700:0', '--mark-class', '1:700:700:0']
    folder = _run(base + ['--write', '900:0x00C4:0x1234', '--write', '1200:0x00D8:0x00010001'])
    marks = {_expect_fields(w)['cls']: _expect_fields(w)['mark']
             for w in _words(folder, 'expect.hex')}
    # Class 0 stays certain, class 1 goes from never to certain
    assert marks == {0: 1, 1: 2, 2: 0, 3: 0}
    folder = _run(base + ['--write', '900:0x00A0:0x2'])
    marks = {_expect_fields(w)['cls']: _expect_fields(w)['mark']
             for w in _words(folder, 'expect.hex')}
    assert marks == {0: 2, 1: 0, 2: 0, 3: 0}


def test_mark_arguments_refuse_bad_values():
    for argv in (['--mark-queue', '4:1:2:3'], ['--mark-class', '0:2048:1:1'],
                 ['--mark-queue', '0:1:2:65536'], ['--mark-class', '0:1:2']):
        try:
            model.mark_arguments(model.build_parser().parse_args(argv))
        except SystemExit:
            continue
        raise AssertionError(argv)


if __name__ == '__main__':
    failures = 0
    for name, function in sorted(globals().items()):
        if name.startswith('test_') and callable(function):
            try:
                function()
                print(f'PASS {name}')
            except Exception as error:  # noqa: BLE001
                failures += 1
                print(f'FAIL {name}: {error!r}')
    sys.exit(1 if failures else 0)
