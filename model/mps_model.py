#!/usr/bin/env python3
# =============================================================================
# mps_model.py : transaction-level reference model of Mariposite-IQS
# =============================================================================

import argparse
import os
import sys
from collections import deque, namedtuple

import numpy as np

# =============================================================================
# Architecture constants
# =============================================================================

NUM_CLASSES = 4
SLOT_CYCLES = 8
TS_MOD = 1 << 16
AGE_MAX = TS_MOD - 1
WEIGHT_MAX = 255
RESET_CREDITS = 64
EGRESS_FIFO_CELLS = 64
PAYLOAD_BYTES = 240
BEAT_BYTES = 32
MAX_ENDS = 4
GOLDEN = 0x9E3779B9
MASK32 = 0xFFFFFFFF

# 100 Gb/s in bytes per 425 MHz cycle
PORT_BYTES_PER_CYCLE = 100e9 / 8 / 425e6

STAGE_LENGTHS = {
    4:  (3, 5, 7),
    8:  (5, 7, 11, 13, 17),
    16: (11, 13, 17, 19, 23, 29, 31),
    32: (17, 19, 23, 29, 31, 37, 41, 43, 47),
    64: (37, 41, 43, 47, 53, 59, 61, 67, 71, 73, 79),
}

LFSR_TAPS = {
    3:  (3, 2),          5:  (5, 3),          7:  (7, 6),
    11: (11, 9),         13: (13, 4, 3, 1),   17: (17, 14),
    19: (19, 6, 2, 1),   23: (23, 18),        29: (29, 27),
    31: (31, 28),        37: (37, 5, 4, 3, 2, 1),
    41: (41, 38),        43: (43, 42, 38, 37), 47: (47, 42),
    53: (53, 52, 38, 37), 59: (59, 58, 38, 37), 61: (61, 60, 46, 45),
    67: (67, 66, 58, 57), 71: (71, 65),        73: (73, 48),
    79: (79, 70),
    16: (16, 15, 13, 4),
}

CELLS_PER_INPUT = {4: 512, 8: 512, 16: 512, 32: 1024, 64: 1024}
SEARCHERS = {4: 2, 8: 2, 16: 4, 32: 4, 64: 8}
SEARCH_LENGTH = 31
SEARCH_ITERATIONS = 3

RESET_CONFIG = {
    'in_en':            None,   # all ones over the build's ports
    'out_en':           None,
    'class_weight':     0x1111,
    'weight_mode':      0,
    'age_threshold':    0x0400,
    'age_boost':        0x40,
    'mc_age_threshold': 0x0400,
    'rnd_seed':         0x2545F491,
    'search_seed':      0x9E3779B9,
    'mark_enable':      0,
    'mark_seed':        0xACE1,
}

# Priority flow control
ELIG_MAX           = 3
PFC_K              = 3      # cells of one output and class not yet counted when B rises
PFC_R              = 5      # credits that one class needs for one cell per slot
CLASS_LIMIT_MAX    = (RESET_CREDITS - PFC_R) // 3 - PFC_K
CLASS_LIMIT_RESET  = CLASS_LIMIT_MAX
PAUSE_BOUND_CYCLES = 29     # sample of the pause to the last beat of its class
NULLS_PER_RISE     = 2      # null cells at one output for one rise of B in the copy
ELIG_COPY_LAG      = 1      # eligible counts of slot s take the copy B_(s-1)


def threshold_resets(cells):
    """XOFF and XON thresholds after reset for a buffer of the given cells."""
    return cells // 8, cells // 16


for _cls in range(NUM_CLASSES):
    RESET_CONFIG[f'xoff_threshold{_cls}'], RESET_CONFIG[f'xon_threshold{_cls}'] = \
        threshold_resets(512)

# Congestion marking registers, one word each as the register map holds it
for _cls in range(NUM_CLASSES):
    RESET_CONFIG[f'mark_queue_limits{_cls}'] = 0x00400010
    RESET_CONFIG[f'mark_queue_slope{_cls}'] = 0x0555
    RESET_CONFIG[f'mark_class_limits{_cls}'] = 0x01000040
    RESET_CONFIG[f'mark_class_slope{_cls}'] = 0x0155

CONFIG_KEYS = tuple(RESET_CONFIG) + ('seed_load',)
NUM_GROUPS = 64
AGE_MAX = TS_MOD - 1

GRANT_NONE = 0
GRANT_UNICAST = 1
GRANT_MULTICAST = 2
GRANT_RELEASE = 3

# =============================================================================
# LFSRs and Benes network
# =============================================================================


class Lfsr:
    def __init__(self, length, state):
        self.length = length
        self.full = (1 << length) - 1
        self.mask = 0
        for tap in LFSR_TAPS[length]:
            self.mask |= 1 << (tap - 1)
        self.state = state & self.full

    def step(self, count=1):
        state = self.state
        for _ in range(count):
            feedback = (state & self.mask).bit_count() & 1
            state = ((state << 1) | feedback) & self.full
        self.state = state


def seed_state(length, seed, index):
    u = (seed ^ ((GOLDEN * (index + 1)) & MASK32)) & MASK32
    wide = (u << 64) | (u << 32) | u
    state = wide & ((1 << length) - 1)
    if state == 0:
        state = 1
    return state


def benes_matching(controls, log_ports):
    """Output of every input for the given stage control words."""
    ports = 1 << log_ports
    position = list(range(ports))
    for stage, control in enumerate(controls):
        bit = stage if stage < log_ports else 2 * log_ports - 2 - stage
        low_mask = (1 << bit) - 1
        for switch in range(ports // 2):
            if (control >> switch) & 1:
                p0 = ((switch >> bit) << (bit + 1)) | (switch & low_mask)
                p1 = p0 | (1 << bit)
                position[p0], position[p1] = position[p1], position[p0]
    matching = [0] * ports
    for out, value in enumerate(position):
        matching[value] = out
    return matching


class RandomCandidate:
    def __init__(self, ports, seed):
        self.ports = ports
        self.log_ports = ports.bit_length() - 1
        self.lengths = STAGE_LENGTHS[ports]
        self.load(seed)

    def load(self, seed):
        self.lfsrs = [Lfsr(length, seed_state(length, seed, stage))
                      for stage, length in enumerate(self.lengths)]

    def controls(self):
        mask = (1 << (self.ports // 2)) - 1
        return [lfsr.state & mask for lfsr in self.lfsrs]

    def matching(self):
        return benes_matching(self.controls(), self.log_ports)

    def advance(self):
        for lfsr in self.lfsrs:
            lfsr.step(self.ports // 2)

# =============================================================================
# Searchers
# =============================================================================


class Searchers:
    def __init__(self, ports, count, seed):
        self.ports = ports
        self.log_ports = ports.bit_length() - 1
        self.count = count
        self.load(seed)

    def load(self, seed):
        self.lfsrs = [Lfsr(SEARCH_LENGTH, seed_state(SEARCH_LENGTH, seed, index))
                      for index in range(self.count)]

    def pairings(self):
        """Pairings of the next computation, drawn from the states held now."""
        mask = self.ports - 1
        draws = []
        for lfsr in self.lfsrs:
            probe = Lfsr(SEARCH_LENGTH, lfsr.state)
            row = []
            for _ in range(SEARCH_ITERATIONS):
                probe.step(self.log_ports)
                row.append((probe.state & mask) or mask)
            draws.append(tuple(row))
        return draws

    def advance(self):
        for lfsr in self.lfsrs:
            lfsr.step(SEARCH_ITERATIONS * self.log_ports)


def search(start, pairings, weights):
    """Pairwise exchanges of one searcher on one weight matrix."""
    matching = np.asarray(start, np.int64)
    rows = np.arange(len(matching))
    for distance in pairings:
        partner = rows ^ distance
        swapped = matching[partner]
        gain = (weights[rows, swapped] + weights[partner, matching]
                - weights[rows, matching] - weights[partner, swapped])
        matching = np.where(gain > 0, swapped, matching)
    return [int(x) for x in matching]

# =============================================================================
# Greedy candidate
# =============================================================================


def greedy(weights):
    """One weighted request-grant round on a snapshot, then the rank completion."""
    weights = np.asarray(weights, np.int64)
    ports = weights.shape[0]
    rows = np.arange(ports)

    # Request: heaviest edge of the row, lowest output on a tie
    request = weights.argmax(axis=1)
    requesting = weights[rows, request] > 0

    # Grant: heaviest requester, lowest input on a tie
    offer = np.full((ports, ports), -1, np.int64)
    offer[rows[requesting], request[requesting]] = weights[rows[requesting],
                                                           request[requesting]]
    granted = offer.max(axis=0) > 0
    winner = offer.argmax(axis=0)
    matching = np.full(ports, -1, np.int64)
    matching[winner[granted]] = rows[granted]

    # Completion: unmatched inputs and outputs paired in index order
    matching[matching < 0] = rows[~granted]
    return [int(x) for x in matching]

# =============================================================================
# Weight function
# =============================================================================


def compress(value):
    if value < 64:
        return value
    if value < 192:
        return 64 + ((value - 64) >> 1)
    if value < 448:
        return 128 + ((value - 192) >> 2)
    if value < 960:
        return 192 + ((value - 448) >> 3)
    return 255


def compress_array(value):
    value = np.asarray(value, dtype=np.int64)
    return np.select(
        [value < 64, value < 192, value < 448, value < 960],
        [value, 64 + ((value - 64) >> 1), 128 + ((value - 192) >> 2),
         192 + ((value - 448) >> 3)],
        255)


def edge_weights(avail, ts, credit, config, slot_count, saturated=None, eligible=None):
    ports = avail.shape[0]
    in_en = np.array([(config['in_en'] >> i) & 1 for i in range(ports)], bool)
    out_en = np.array([(config['out_en'] >> j) & 1 for j in range(ports)], bool)
    age = (slot_count - ts) % TS_MOD
    if saturated is not None:
        age = np.where(saturated, AGE_MAX, age)
    if config['weight_mode'] == 0:
        boost = np.where(age >= config['age_threshold'], config['age_boost'], 0)
        weight = np.minimum(compress_array(avail) + boost, WEIGHT_MAX)
    else:
        weight = np.minimum(1 + compress_array(age), WEIGHT_MAX)
    live = (avail > 0) & in_en[:, None] & out_en[None, :] & (credit > 0)[None, :]
    if eligible is not None:
        live &= eligible
    return np.where(live, weight, 0).astype(np.int64)

# =============================================================================
# Congestion marking
# =============================================================================

MARK_LENGTH      = 16
MARK_STEPS       = 16       # LFSR steps per slot
MARK_GOLDEN      = 0x9E37
MARK_MASK        = 0xFFFF
MARK_LIMIT_MASK  = 0x7FF
MARK_ENABLE_MASK = 0xF

ADDR_CONTROL           = 0x0008
ADDR_MARK_ENABLE       = 0x00A0
ADDR_MARK_SEED         = 0x00A4
ADDR_MARK_QUEUE_LIMITS = 0x00C0
ADDR_MARK_QUEUE_SLOPE  = 0x00C4
ADDR_MARK_CLASS_LIMITS = 0x00C8
ADDR_MARK_CLASS_SLOPE  = 0x00CC
MARK_CLASS_STRIDE      = 16

UNICAST = 'unicast'
MULTICAST = 'multicast'


def mark_seed_state(seed, index):
    u = (seed ^ (MARK_GOLDEN * (index + 1))) & MARK_MASK
    return u or 1


def _mark_step_tables():
    # Sixteen steps are linear in the state, so each byte of the state maps
    # through its own table and the two images are XORed
    tables = []
    for shift in (0, 8):
        table = np.zeros(256, np.int64)
        for value in range(256):
            lfsr = Lfsr(MARK_LENGTH, value << shift)
            lfsr.step(MARK_STEPS)
            table[value] = lfsr.state
        tables.append(table)
    return tables


MARK_STEP_LOW, MARK_STEP_HIGH = _mark_step_tables()


class MarkLfsrs:
    """The marking LFSR of every input. state[i] is r(i, T) during slot T."""

    def __init__(self, ports, seed):
        self.ports = ports
        self.load(seed)

    def load(self, seed):
        self.state = np.array([mark_seed_state(seed, i) for i in range(self.ports)], np.int64)

    def advance(self):
        self.state = MARK_STEP_LOW[self.state & 0xFF] ^ MARK_STEP_HIGH[self.state >> 8]

    def end_of_slot(self, seed_load, seed):
        if seed_load:
            self.load(seed)
        else:
            self.advance()


def mark_trigger(depth, low, high, slope, r):
    return depth >= high or (depth >= low and r < (depth - low) * slope)


def mark_limits(config, cls):
    """(MIN, MAX, S) of the queue trigger and of the class trigger of a class."""
    rows = []
    for name in ('queue', 'class'):
        limits = config[f'mark_{name}_limits{cls}']
        rows.append((limits & MARK_LIMIT_MASK, (limits >> 16) & MARK_LIMIT_MASK,
                     config[f'mark_{name}_slope{cls}'] & MARK_MASK))
    return rows


def mark_decision(config, cls, q, n, r):
    """(mark, queue trigger, class trigger) of one cell."""
    queue, held = mark_limits(config, cls)
    by_queue = mark_trigger(q, *queue, r)
    by_class = mark_trigger(n, *held, r)
    enable = (config['mark_enable'] >> cls) & 1
    return bool(enable and (by_queue or by_class)), by_queue, by_class


def trigger_outcome(low, high, slope, cells):
    """'always', 'never' or 'maybe' for depths from 1 to cells. r is never 0,
    so a product of 1 never marks."""
    if high <= 1:
        return 'always'
    if high > cells and (low > cells or (cells - low) * slope <= 1):
        return 'never'
    return 'maybe'


def mark_expectation(config, cls, cells):
    """0 no mark, 1 a mark, 2 either, for every cell of a class whatever q and n."""
    if not (config['mark_enable'] >> cls) & 1:
        return 0
    outcomes = [trigger_outcome(*limits, cells) for limits in mark_limits(config, cls)]
    if 'always' in outcomes:
        return 1
    if outcomes == ['never', 'never']:
        return 0
    return 2


# One decision, with the unicast output (None for multicast) and the enqueue
# slot of the cell
MarkDecision = namedtuple('MarkDecision', ('slot', 'input', 'cls', 'kind', 'q', 'n', 'r', 'mark',
                                           'by_queue', 'by_class', 'output', 'enqueued'))


def mark_arguments(args):
    """Register values that --mark-enable, --mark-seed, --mark-queue and
    --mark-class give, keyed as the configuration."""
    values = {}
    if getattr(args, 'mark_enable', None):
        values['mark_enable'] = parse_int(args.mark_enable) & MARK_ENABLE_MASK
    if getattr(args, 'mark_seed', None):
        values['mark_seed'] = parse_int(args.mark_seed) & MARK_MASK
    for name in ('queue', 'class'):
        for item in getattr(args, f'mark_{name}', None) or []:
            parts = item.split(':')
            if len(parts) != 4:
                raise SystemExit(f'--mark-{name} {item} is malformed')
            cls, low, high, slope = (int(x, 0) for x in parts)
            if not (0 <= cls < NUM_CLASSES and 0 <= low <= MARK_LIMIT_MASK
                    and 0 <= high <= MARK_LIMIT_MASK and 0 <= slope <= MARK_MASK):
                raise SystemExit(f'--mark-{name} {item} is out of range')
            values[f'mark_{name}_limits{cls}'] = low | (high << 16)
            values[f'mark_{name}_slope{cls}'] = slope
    return values


def mark_address(key):
    """Register address of a marking configuration key."""
    if key == 'mark_enable':
        return ADDR_MARK_ENABLE
    if key == 'mark_seed':
        return ADDR_MARK_SEED
    base = {'mark_queue_limits': ADDR_MARK_QUEUE_LIMITS, 'mark_queue_slope': ADDR_MARK_QUEUE_SLOPE,
            'mark_class_limits': ADDR_MARK_CLASS_LIMITS, 'mark_class_slope': ADDR_MARK_CLASS_SLOPE}
    return base[key[:-1]] + MARK_CLASS_STRIDE * int(key[-1])


MARK_KEYS = ('mark_enable', 'mark_seed') + tuple(
    f'mark_{name}_{field}{cls}' for cls in range(NUM_CLASSES)
    for name in ('queue', 'class') for field in ('limits', 'slope'))
MARK_ADDRESSES = {mark_address(key): key for key in MARK_KEYS}


# =============================================================================
# Scheduler environment: configuration timeline, buffer managers, egresses
# =============================================================================


def parse_int(text):
    return int(text, 0) if text.lower().startswith('0x') else int(text, 16)


def group_index(key):
    """Group number of a key groupG, or None."""
    if key.startswith('group') and key[5:].isdigit() and int(key[5:]) < NUM_GROUPS:
        return int(key[5:])
    return None


def parse_groups(spec, ports):
    """--groups G=HEX,G=HEX: group masks written before traffic."""
    table = [0] * NUM_GROUPS
    for item in spec.split(',') if spec else []:
        group, mask = item.split('=', 1)
        table[int(group)] = parse_int(mask) & ((1 << ports) - 1)
    return table


def parse_events(items, slots):
    """--event SLOT:PHASE:KEY=VALUE, value in hex."""
    events = {}
    for item in items or []:
        slot_text, phase_text, assignment = item.split(':', 2)
        key, value = assignment.split('=', 1)
        if key not in CONFIG_KEYS and group_index(key) is None:
            raise SystemExit(f'unknown configuration key {key}')
        slot, phase = int(slot_text), int(phase_text)
        if not 0 <= phase < SLOT_CYCLES:
            raise SystemExit(f'phase out of range in {item}')
        if slot < slots:
            events.setdefault(slot, []).append((phase, key, parse_int(value)))
    return events


class ConfigTimeline:
    """Per-slot configuration words as the testbench drives them.

    Every slot carries one set of register values and the phase in which they
    are driven, plus an optional SEED_LOAD pulse and its phase. Changes of one
    slot share one phase so that the ledger sample in phase 6 is unambiguous.
    """

    def __init__(self, ports, slots, events, groups=None, marking=None):
        base = dict(RESET_CONFIG)
        base['in_en'] = (1 << ports) - 1
        base['out_en'] = (1 << ports) - 1
        for cls in range(NUM_CLASSES):
            base[f'xoff_threshold{cls}'], base[f'xon_threshold{cls}'] = \
                threshold_resets(CELLS_PER_INPUT[ports])
        base['groups'] = tuple(groups or [0] * NUM_GROUPS)
        base.update(marking or {})
        self.lines = []
        value = dict(base)
        for slot in range(slots):
            phase = 0
            seed_load = 0
            seed_phase = 0
            for event_phase, key, event_value in events.get(slot, []):
                if key == 'seed_load':
                    seed_load = event_value & 1
                    seed_phase = event_phase
                elif group_index(key) is not None:
                    value = dict(value)
                    table = list(value['groups'])
                    table[group_index(key)] = event_value & ((1 << ports) - 1)
                    value['groups'] = tuple(table)
                    phase = event_phase
                elif key in MARK_KEYS:
                    # Marking reads its registers in phase 7, so any phase of the
                    # slot is seen and the driven phase of the line stays as it is
                    value = dict(value)
                    value[key] = event_value
                else:
                    value = dict(value)
                    if key in ('in_en', 'out_en'):
                        event_value &= (1 << ports) - 1
                    value[key] = event_value
                    phase = event_phase
            self.lines.append({'value': value, 'phase': phase,
                               'seed_load': seed_load, 'seed_phase': seed_phase})
        self.reset_value = base

    def line(self, slot):
        if slot < len(self.lines):
            return self.lines[slot]
        return {'value': self.lines[-1]['value'], 'phase': 0,
                'seed_load': 0, 'seed_phase': 0}


class BufferManagers:
    """Per-(edge, class) FIFOs of enqueue stamps, the class round robin and
    the multicast queues with one head per class."""

    def __init__(self, ports):
        self.ports = ports
        self.fifo = [[[deque() for _ in range(NUM_CLASSES)]
                      for _ in range(ports)] for _ in range(ports)]
        self.pointer = np.zeros((ports, ports), np.int64)
        self.count = np.zeros((ports, ports), np.int64)
        self.stored = np.zeros(ports, np.int64)
        self.pending = [None] * ports
        self.mqueue = [[deque() for _ in range(NUM_CLASSES)] for _ in range(ports)]
        self.heads = [[None] * NUM_CLASSES for _ in range(ports)]
        self.last_fanout = [[0] * NUM_CLASSES for _ in range(ports)]
        self.flush_pending = [set() for _ in range(ports)]

    def flush_input(self, i):
        self.flush_pending[i].update(range(self.ports))

    def flush_multicast(self, i):
        for queue in self.mqueue[i]:
            self.stored[i] -= len(queue)
            queue.clear()
        self.heads[i] = [None] * NUM_CLASSES

    def flush_output(self, j):
        for pending in self.flush_pending:
            pending.add(j)

    def flush_step(self, i, granted=None):
        """Flushes one pending edge of input i that holds cells and returns
        its output, or None. The edge of a unicast grant presented in the slot
        goes first, then the lowest. Empty pending edges are dropped without
        an event."""
        order = sorted(self.flush_pending[i])
        if granted in self.flush_pending[i]:
            order.remove(granted)
            order.insert(0, granted)
        for j in order:
            self.flush_pending[i].discard(j)
            cells = sum(len(queue) for queue in self.fifo[i][j])
            if cells:
                for queue in self.fifo[i][j]:
                    queue.clear()
                self.stored[i] -= cells
                return j
        return None

    def multicast_update(self, i, cell, leave, groups):
        """Heads of input i after the update of one slot.

        cell is a multicast cell enqueued in the slot ({'cls', 'group', 'cont',
        'slot'}) or None, and leave is the class of a multicast grant with free
        or of a release grant presented in the slot, or None. groups is the
        group table as sampled at the update.
        """
        queues = self.mqueue[i]
        if cell is not None:
            queues[cell['cls']].append(cell)
            self.stored[i] += 1
        if leave is not None:
            head = self.heads[i][leave]
            assert head is not None, f'input {i}: class {leave} head leaves with none valid'
            assert queues[leave][0] is head['cell']
            queues[leave].popleft()
            self.stored[i] -= 1
            self.heads[i][leave] = None

        # A cell that becomes the head of its class latches its fanout
        for cls in range(NUM_CLASSES):
            if self.heads[i][cls] is not None or not queues[cls]:
                continue
            cell = queues[cls][0]
            if cell['cont']:
                fanout = self.last_fanout[i][cls]
            else:
                fanout = groups[cell['group']] & ((1 << self.ports) - 1)
            self.last_fanout[i][cls] = fanout
            self.heads[i][cls] = {'cell': cell, 'cls': cls, 'fanout': fanout,
                                  'slot': cell['slot']}

    def head_ts(self, i, j, slot):
        # Oldest by the 16-bit age at the event, the lower class on a tie
        best = None
        for queue in self.fifo[i][j]:
            if queue:
                age = (slot - queue[0]) % TS_MOD
                if best is None or age > best[0]:
                    best = (age, queue[0])
        return best[1] % TS_MOD if best else 0

    def pick(self, i, j, class_weight, blocked=(False,) * NUM_CLASSES):
        """Class served by a grant on edge (i, j), or None for a null cell."""
        queues = self.fifo[i][j]
        ready = [bool(queues[c]) and not blocked[c] for c in range(NUM_CLASSES)]
        current = int(self.pointer[i, j])
        weight = (class_weight >> (4 * current)) & 0xF or 1
        if ready[current] and self.count[i, j] < weight:
            self.count[i, j] += 1
            return current
        for step in (1, 2, 3, 4):
            candidate = (current + step) % NUM_CLASSES
            if ready[candidate]:
                self.pointer[i, j] = candidate
                self.count[i, j] = 1
                return candidate
        return None

    def queue_cells(self):
        """Cells of every unicast queue, indexed input, output, class."""
        return np.array([[[len(queue) for queue in edge] for edge in row] for row in self.fifo],
                        np.int64).reshape(self.ports, self.ports, NUM_CLASSES)

    def class_cells(self, cells):
        """Cells of every class held by every input, unicast and multicast."""
        held = cells.sum(axis=1)
        for i in range(self.ports):
            for cls, queue in enumerate(self.mqueue[i]):
                held[i, cls] += len(queue)
        return held


def eligible_counts(cells, blocked):
    """e(i, o) from the queue cells and the blocked matrix of the same slot."""
    return np.minimum(ELIG_MAX, (cells * ~np.asarray(blocked, bool)[None, :, :]).sum(axis=2))


def xoff_update(xoff, held, config, in_en):
    """XOFF per input and class loaded at the end of phase 7 of one slot."""
    rise = np.array([config[f'xoff_threshold{c}'] for c in range(NUM_CLASSES)])[None, :]
    fall = np.array([config[f'xon_threshold{c}'] for c in range(NUM_CLASSES)])[None, :]
    level = (held >= rise) | (xoff & (held > fall))
    return level & (rise != 0) & np.asarray(in_en, bool)[:, None]


def port_bits(mask, ports):
    return np.array([(mask >> p) & 1 for p in range(ports)], bool)


class Fill:
    """Residuals, nomination, release, reservations, edge drop, round and
    multicast fanout."""

    def __init__(self, ports):
        self.ports = ports
        self.residual = np.zeros((ports, NUM_CLASSES, ports), bool)
        self.loaded = np.zeros((ports, NUM_CLASSES), bool)
        self.age_held = np.zeros((ports, NUM_CLASSES), bool)
        self.nomination = np.zeros(ports, np.int64)
        self.grant_pointer = np.zeros(ports, np.int64)
        self.accept_pointer = np.zeros(ports, np.int64)
        self.mcast_pointer = np.zeros(ports, np.int64)

    def run(self, chosen, avail, credit, config, heads, slot_count, blocked=None):
        """Grants of one computation.

        heads[i][c] is the multicast head of class c of input i (None or a
        dict with 'fanout' and the absolute enqueue 'slot'), and slot_count
        is the absolute slot counter T of the slot after the computation. avail
        is zero on edges that are not eligible, and blocked is the N x 4 matrix
        B of the ledger.
        """
        n = self.ports
        rows = np.arange(n)
        chosen = np.asarray(chosen, np.int64)
        in_en = port_bits(config['in_en'], n)
        out_en = port_bits(config['out_en'], n)
        credited = np.asarray(credit) > 0
        nonzero = np.asarray(avail) > 0
        valid = np.array([[head is not None for head in row] for row in heads], bool)
        blocked = (np.zeros((n, NUM_CLASSES), bool) if blocked is None
                   else np.asarray(blocked, bool))
        # open_outputs[c, j]: output j has credit and is not blocked for class c
        open_outputs = credited[None, :] & ~blocked.T

        # Age of every valid head, held at AGE_MAX once a computation finds it
        # there. An inactive input loses its held ages, so the first head after
        # the enable ages from its own timestamp.
        self.age_held &= in_en[:, None] & valid
        elapsed = np.array([[0 if head is None else slot_count - head['slot'] for head in row]
                            for row in heads], np.int64)
        self.age_held |= in_en[:, None] & valid & (elapsed >= AGE_MAX)
        age = np.where(self.age_held, AGE_MAX, elapsed % TS_MOD)

        # Residuals, cleared and never loaded while the input is inactive
        self.residual[~in_en] = False
        self.loaded &= in_en[:, None]
        for i, cls in zip(*np.nonzero(valid & ~self.loaded & in_en[:, None])):
            self.residual[i, cls] = port_bits(heads[i][cls]['fanout'], n)
            self.loaded[i, cls] = True
        self.residual &= out_en[None, None, :]
        holding = self.residual.any(axis=2)

        # Nomination: the oldest ready head that is old, else the first ready
        # head from p(i); equal ages go by the order from p(i)
        usable = (self.residual & open_outputs[None, :, :]).any(axis=2)
        ready = in_en[:, None] & valid & (~holding | usable)
        old = valid & (age >= config['mc_age_threshold'])
        order = (self.nomination[:, None] + np.arange(NUM_CLASSES)[None, :]) % NUM_CLASSES
        ready_in_order = ready[rows[:, None], order]
        old_in_order = ready_in_order & old[rows[:, None], order]
        age_in_order = np.where(old_in_order, age[rows[:, None], order], -1)
        oldest_in_order = old_in_order & (age_in_order == age_in_order.max(axis=1)[:, None])
        pick_in_order = np.where(old_in_order.any(axis=1)[:, None], oldest_in_order, ready_in_order)
        nominated = ready_in_order.any(axis=1)
        nominee = np.where(nominated, order[rows, pick_in_order.argmax(axis=1)], 0)
        residual = self.residual[rows, nominee] & nominated[:, None]
        nominee_holding = residual.any(axis=1)
        nominee_blocked = blocked[:, nominee].T
        passed_over = in_en[:, None] & valid & holding & ~usable

        # Release
        released = nominated & ~nominee_holding

        # Aged heads and reservations
        aged = nominated & nominee_holding & (age[rows, nominee] >= config['mc_age_threshold'])
        reservation = residual & aged[:, None] & credited[None, :] & ~nominee_blocked
        reserving = reservation.any(axis=1)
        reserved = reservation.any(axis=0)

        # Edge drop
        kept = (in_en & ~released & ~reserving & out_en[chosen] & credited[chosen]
                & ~reserved[chosen] & nonzero[rows, chosen])
        unicast = np.where(kept, chosen, -1)
        stolen = (in_en & ~released & ~reserving & out_en[chosen] & credited[chosen]
                  & reserved[chosen] & nonzero[rows, chosen])
        preempted = released & out_en[chosen] & credited[chosen] & nonzero[rows, chosen]

        # Request, grant, accept
        free_input = in_en & ~kept & ~released & ~reserving
        matched_output = np.zeros(n, bool)
        matched_output[chosen[kept]] = True
        free_output = out_en & credited & ~matched_output & ~reserved
        request = free_input[:, None] & free_output[None, :] & nonzero
        grant_rank = np.where(request, (rows[:, None] - self.grant_pointer[None, :]) % n, n)
        granting = request.any(axis=0)
        offer = np.zeros((n, n), bool)
        offer[grant_rank.argmin(axis=0)[granting], rows[granting]] = True
        accept_rank = np.where(offer, (rows[None, :] - self.accept_pointer[:, None]) % n, n)
        accepting = offer.any(axis=1)
        accepted = accept_rank.argmin(axis=1)
        for i in np.flatnonzero(accepting):
            j = int(accepted[i])
            unicast[i] = j
            self.grant_pointer[j] = (i + 1) % n
            self.accept_pointer[i] = (j + 1) % n

        # Multicast fanout of the nominated heads, aged heads first
        granted_output = np.zeros(n, bool)
        granted_output[unicast[unicast >= 0]] = True
        remaining = out_en & credited & ~granted_output
        candidate = nominated & nominee_holding & ~released & (unicast < 0)
        hold = residual & candidate[:, None] & remaining[None, :] & ~nominee_blocked
        rank = (rows[:, None] - self.mcast_pointer[None, :]) % n + np.where(aged, 0, n)[:, None]
        rank = np.where(hold, rank, 2 * n)
        served = hold.any(axis=0)
        copies = np.zeros((n, n), bool)
        winner = rank.argmin(axis=0)
        copies[winner[served], rows[served]] = True
        self.mcast_pointer[served] = (winner[served] + 1) % n

        # Residual update and nomination pointer
        multicast = copies.any(axis=1)
        self.residual[rows, nominee] &= ~copies
        free = multicast & ~self.residual[rows, nominee].any(axis=1)
        leaving = free | released
        self.loaded[rows[leaving], nominee[leaving]] = False
        self.age_held[rows[leaving], nominee[leaving]] = False
        # The pointer passes a head that leaves, or that is not aged and got
        # nothing, and stays on a partly served or aged one
        passed = leaving | (nominated & ~aged & ~multicast & ~released)
        self.nomination = np.where(passed, (nominee + 1) % NUM_CLASSES,
                                   np.where(nominated, nominee, self.nomination))

        kind = np.where(unicast >= 0, GRANT_UNICAST,
                        np.where(multicast, GRANT_MULTICAST,
                                 np.where(released, GRANT_RELEASE, GRANT_NONE)))
        mc_class = np.where((kind == GRANT_MULTICAST) | (kind == GRANT_RELEASE), nominee, 0)
        return {
            'grants': [None if j < 0 else int(j) for j in unicast],
            'kind': [int(x) for x in kind],
            'free': [int(x) for x in free],
            'mc_class': [int(x) for x in mc_class],
            'copies': [int(sum(1 << int(j) for j in np.flatnonzero(row))) for row in copies],
            'nominated': [int(c) if ok else None for c, ok in zip(nominee, nominated)],
            'round': int(accepting.sum()),
            'aged': int(aged.sum()),
            'reserved': int(reserved.sum()),
            'stolen': int(stolen.sum()),
            'preempted': int(preempted.sum()),
            'passed_over': int(passed_over.sum()),
            'blocked_waits': int((residual & nominee_blocked & candidate[:, None]
                                  & remaining[None, :]).any(axis=1).sum()),
        }


class SchedulerModel:
    """Ledger, snapshots, candidates, argmax and fill of mps_sched."""

    def __init__(self, ports, reset_config, searchers=0, greedy=None):
        self.ports = ports
        self.greedy = searchers > 0 if greedy is None else greedy
        self.occ = np.zeros((ports, ports), np.int64)
        self.gif = np.zeros((ports, ports), np.int64)
        self.ts = np.zeros((ports, ports), np.int64)
        self.age_saturated = np.zeros((ports, ports), bool)
        self.credit = np.full(ports, RESET_CREDITS, np.int64)
        self.random = RandomCandidate(ports, reset_config['rnd_seed'])
        self.searchers = Searchers(ports, searchers, reset_config['search_seed'])
        self.identity = list(range(ports))
        self.held = list(self.identity)
        self.start = list(self.identity)
        self.pairings = self.searchers.pairings()
        self.snapshot = np.zeros((ports, ports), np.int64)
        self.previous_grants = [None] * ports
        self.random_matching = list(self.identity)
        self.fill = Fill(ports)
        self.heads = [[None] * NUM_CLASSES for _ in range(ports)]
        self.elig = None
        self.blocked = np.zeros((ports, NUM_CLASSES), bool)

    def ledger_update(self, slot, enq, deq, grants, returns, config, flush=None, elig=None,
                      blocked=None):
        previous_ts = self.ts.copy()
        for i, event in enumerate(enq):
            if event is not None:
                j, head = event
                self.occ[i, j] += 1
                self.ts[i, j] = head
        for i, event in enumerate(deq):
            if event is not None:
                j, null, head = event
                self.gif[i, j] -= 1
                if not null:
                    self.occ[i, j] -= 1
                self.ts[i, j] = head
        for i, j in enumerate(grants):
            if j is not None:
                self.gif[i, j] += 1
                self.credit[j] -= 1
        self.credit += returns

        # Flushes act after the other events of their edge
        for i, j in enumerate(flush or []):
            if j is not None:
                self.occ[i, j] = 0
        self.config = config
        self.elig = None if elig is None else np.asarray(elig, np.int64)
        self.blocked = np.zeros((self.ports, NUM_CLASSES), bool) if blocked is None \
            else np.asarray(blocked, bool)
        assert (self.occ >= 0).all() and (self.gif >= 0).all(), f'negative count in slot {slot}'
        avail = self.avail()
        assert (self.credit >= 0).all() and (self.credit <= RESET_CREDITS).all()

        # An age that reaches AGE_MAX holds until ts changes or avail is 0
        age = (slot - self.ts) % TS_MOD
        self.age_saturated = (((self.age_saturated & (self.ts == previous_ts)) | (age == AGE_MAX))
                              & (avail > 0))
        return edge_weights(avail, self.ts, self.credit, config, slot % TS_MOD,
                            self.age_saturated, self.eligible())

    def avail(self):
        # A flush can leave occ below gif until the null dequeues arrive
        return np.maximum(self.occ - self.gif, 0)

    def eligible(self):
        # Without eligible counts every edge is eligible, as before the blocked matrix
        if self.elig is None:
            return np.ones((self.ports, self.ports), bool)
        return self.elig > self.gif

    def compute(self, slot, next_snapshot):
        ports = self.ports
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
        rows = np.arange(ports)
        searched = [search(self.start, pairing, self.snapshot) for pairing in self.pairings]
        candidates = [list(self.held)] + searched + [list(self.random_matching)]
        if self.greedy:
            candidates.append(greedy(self.snapshot))
        sums = [int(corrected[rows, candidate].sum()) for candidate in candidates]
        raw_sums = [int(self.snapshot[rows, candidate].sum()) for candidate in candidates]
        chosen_index = 0
        for index, total in enumerate(sums):
            if total > sums[chosen_index]:
                chosen_index = index
        chosen = candidates[chosen_index]

        # Fill against ledger k and the heads after the update of slot k
        fill = self.fill.run(chosen, np.where(self.eligible(), self.avail(), 0), self.credit,
                             self.config, self.heads, slot + 1, self.blocked)
        grants = fill['grants']

        result = {
            'candidates': candidates, 'sums': sums, 'raw_sums': raw_sums,
            'chosen_index': chosen_index, 'chosen': list(chosen),
            'corrected_valid': corrected_valid, 'corrected_output': corrected_output,
            'corrected_weight': corrected_weight, 'grants': grants,
            'held_zero_credit': any(self.credit[j] == 0 for j in self.held),
            'pairings': list(self.pairings), 'fill': fill,
        }
        self.start = self.held
        self.held = list(chosen)
        self.previous_grants = grants
        self.snapshot = next_snapshot
        return result

    def end_of_slot(self, seed_load, rnd_seed, search_seed):
        # Candidates of k + 1 come from the states held in slot k
        self.random_matching = self.random.matching()
        self.pairings = self.searchers.pairings()
        if seed_load:
            self.random.load(rnd_seed)
            self.searchers.load(search_seed)
        else:
            self.random.advance()
            self.searchers.advance()


def make_arrivals(args, rng, ports, slots, timeline=None):
    """Per-slot offered cells per input: None, a unicast cell (output, class)
    or a multicast cell {'cls', 'group', 'cont'}.

    A multicast packet takes the next 1 to --mcast-cells arrivals of its input,
    so its cells follow each other in the class queue. A packet to a group
    whose mask is zero in its first slot is dropped, as at the ingress.
    """
    offered = []
    hot = args.hot % ports
    mcast_rate = args.mcast_rate
    mcast_inputs = parse_int(args.mcast_inputs) if args.mcast_inputs else (1 << ports) - 1
    groups = sorted(int(item.split('=')[0]) for item in args.groups.split(',')) \
        if args.groups else [0]
    packet = [None] * ports
    flows = cell_flows(args, ports) if args.traffic == 'flows' else None
    for slot in range(slots):
        row = []
        draw = rng.random(ports)
        pick = rng.random(ports)
        classes = rng.integers(0, NUM_CLASSES, ports)
        dests = rng.integers(0, ports, ports)
        if mcast_rate > 0:
            mcast_draw = rng.random(ports)
            mcast_group = rng.integers(0, len(groups), ports)
            mcast_cells = rng.integers(1, args.mcast_cells + 1, ports)
            table = timeline.line(slot)['value']['groups']
        for i in range(ports):
            if args.traffic == 'flows':
                row.append(flow_cell(flows[i], slot, draw[i]))
                continue
            if draw[i] >= args.load:
                row.append(None)
                continue
            if mcast_rate > 0 and packet[i] is None and (mcast_inputs >> i) & 1 \
                    and mcast_draw[i] < mcast_rate:
                group = groups[int(mcast_group[i])]
                if table[group] == 0:
                    row.append(None)
                    continue
                packet[i] = {'cls': int(classes[i]) if args.classes == 'all' else int(args.classes),
                             'group': group, 'left': int(mcast_cells[i]), 'cont': 0}
            if packet[i] is not None:
                state = packet[i]
                row.append({'cls': state['cls'], 'group': state['group'], 'cont': state['cont']})
                state['cont'] = 1
                state['left'] -= 1
                if state['left'] == 0:
                    packet[i] = None
                continue
            if args.traffic == 'uniform':
                j = int(dests[i])
            elif args.traffic == 'diagonal':
                j = i if pick[i] < 2.0 / 3.0 else (i + 1) % ports
            elif args.traffic == 'incast':
                j = hot
            elif args.traffic == 'single':
                j = (i + slot) % ports
            else:
                raise SystemExit(f'traffic {args.traffic} has no scheduler form')
            cls = int(classes[i]) if args.classes == 'all' else int(args.classes)
            row.append((j, cls))
        offered.append(row)
    return offered


def cell_flows(args, ports):
    """--cell-flow INPUT:OUTPUT:CLASS:LOAD[:START:END], unicast cells per input."""
    flows = [[] for _ in range(ports)]
    for item in args.cell_flow or []:
        parts = item.split(':')
        if len(parts) not in (4, 6):
            raise SystemExit(f'--cell-flow {item} is malformed')
        source, dest, cls = (int(x, 0) for x in parts[:3])
        load = float(parts[3])
        start, end = (int(parts[4]), int(parts[5])) if len(parts) == 6 else (0, 1 << 62)
        if not (0 <= source < ports and 0 <= dest < ports and 0 <= cls < NUM_CLASSES
                and 0.0 <= load <= 1.0):
            raise SystemExit(f'--cell-flow {item} is out of range')
        flows[source].append((start, end, load, dest, cls))
    return flows


def flow_cell(flows, slot, draw):
    """Cell of the first flow whose share of the unit interval holds draw."""
    total = 0.0
    for start, end, load, dest, cls in flows:
        if start <= slot < end:
            total += load
            if draw < total:
                return (dest, cls)
    if total > 1.0 + 1e-9:
        raise SystemExit(f'cell flows of one input offer {total} in slot {slot}')
    return None


def make_block(args, ports, slots):
    """Blocked matrix B of every slot, indexed slot, output, class."""
    block = np.zeros((slots + 3, ports, NUM_CLASSES), bool)
    for item in args.block or []:
        parts = item.split(':')
        if len(parts) != 4:
            raise SystemExit(f'--block {item} is malformed')
        out, cls, start, end = (int(x, 0) for x in parts)
        if not (0 <= out < ports and 0 <= cls < NUM_CLASSES and 0 <= start <= end):
            raise SystemExit(f'--block {item} is out of range')
        block[start:end, out, cls] = True
    if args.block_toggle > 0:
        # A generator of its own keeps the arrivals of a seed as they were
        rng = np.random.default_rng(args.seed + 0xB10C)
        outputs = port_bits(parse_int(args.block_outputs), ports) if args.block_outputs \
            else np.ones(ports, bool)
        classes = port_bits(parse_int(args.block_classes), NUM_CLASSES)
        mask = outputs[:, None] & classes[None, :]
        state = np.zeros((ports, NUM_CLASSES), bool)
        for slot in range(slots):
            state ^= (rng.random((ports, NUM_CLASSES)) < args.block_toggle) & mask
            block[slot] |= state
    return block


def harness_arrivals(args, ports, slots):
    """Offered cells of the quality harness, from its own xorshift generator."""
    mask = (1 << 64) - 1
    state = ((0x6A09E667 << 32) | (args.seed & MASK32)) ^ 0x9E3779B97F4A7C15

    def draw():
        nonlocal state
        state ^= (state << 13) & mask
        state ^= state >> 7
        state ^= (state << 17) & mask
        return state >> 32

    # Real to integer conversion rounds to nearest, as in the harness
    arrival = int(np.floor(args.load * 4294967296.0 + 0.5))
    diagonal = int(np.floor(4294967296.0 * 2.0 / 3.0 + 0.5))
    offered = []
    for _ in range(slots):
        row = []
        for i in range(ports):
            if draw() >= arrival:
                row.append(None)
                continue
            if args.traffic == 'diagonal':
                j = i if draw() < diagonal else (i + 1) % ports
            elif args.traffic == 'uniform':
                j = draw() % ports
            else:
                raise SystemExit(f'traffic {args.traffic} has no quality form')
            row.append((j, 0))
        offered.append(row)
    return offered


def make_egress(args, rng, ports, slots):
    """Per-slot drain enable and credit return phase of every output."""
    drain = rng.random((slots, ports)) >= args.stall_prob
    phase = rng.integers(0, SLOT_CYCLES, (slots, ports))
    if args.return_phase is not None:
        phase[:] = args.return_phase
    for item in args.stall or []:
        out, start, end = (int(x) for x in item.split(':'))
        drain[start:end, out] = False
    return drain, phase


def run_scheduler(args, ports, slots, rng, sink=None):
    events = parse_events(args.event, slots)
    timeline = ConfigTimeline(ports, slots, events, parse_groups(args.groups, ports),
                              mark_arguments(args))
    if args.mode == 'quality':
        offered = harness_arrivals(args, ports, slots)
    else:
        offered = make_arrivals(args, rng, ports, slots, timeline)
    drain, return_phase = make_egress(args, rng, ports, slots)
    block = make_block(args, ports, slots)
    cells_cap = args.cells or CELLS_PER_INPUT[ports]

    bm = BufferManagers(ports)
    searchers = SEARCHERS[ports] if args.searchers is None else args.searchers
    greedy_on = searchers > 0 if args.greedy is None else bool(args.greedy)
    sched = SchedulerModel(ports, timeline.reset_value, searchers, greedy_on)
    random_index = searchers + 1
    wire = dict(timeline.reset_value)
    group_wire = wire['groups']
    egress_count = np.zeros(ports, np.int64)
    late_returns = np.zeros(ports, np.int64)
    presented = [None] * ports
    presented_fill = {'kind': [GRANT_NONE] * ports, 'free': [0] * ports,
                      'mc_class': [0] * ports, 'copies': [0] * ports}
    select_history = []
    records = []
    stats = {'offered': 0, 'accepted': 0, 'refused': 0, 'served': 0, 'null': 0,
             'r1_flips': 0, 'chosen_random': 0, 'chosen_searcher': 0, 'chosen_greedy': 0,
             'ties': 0,
             'tie_nonzero': 0, 'creditless_held_lost': 0, 'grants': 0,
             'mc_offered': 0, 'mc_accepted': 0, 'mc_grants': 0, 'mc_copies': 0,
             'mc_free': 0, 'releases': 0, 'round_grants': 0, 'aged_heads': 0,
             'reserved_outputs': 0, 'reserved_from_matching': 0,
             'release_while_matched': 0, 'passed_over': 0, 'group_changed_in_packet': 0,
             'discarded': 0, 'flushes': 0, 'flushed_cells': 0, 'flushed_mc_cells': 0,
             'input_disables': 0,
             'output_disables': 0, 'null_blocked': 0, 'null_flushed': 0,
             'null_outside_window': 0, 'blocked_waits': 0, 'xoff_slots': 0,
             'xoff_rises': 0}
    active_in = np.ones(ports, bool)
    active_out = np.ones(ports, bool)
    discarding = [False] * ports
    xoff = np.zeros((ports, NUM_CLASSES), bool)

    # Marking registers given on the command line are loaded before slot 0,
    # so the LFSRs start from their seed as after a SEED_LOAD
    marking = MarkLfsrs(ports, timeline.reset_value['mark_seed'])
    marks = []
    marked_cells = np.zeros(ports, np.int64)

    for slot in range(slots + 3):
        line = timeline.line(slot)
        in_range = slot < slots

        # Configuration wire at the ledger sample
        if line['phase'] <= 6:
            wire = line['value']
        ledger_config = wire
        if line['phase'] == 7:
            wire = line['value']

        # Heads latch the group table as written up to phase 5
        head_groups = line['value']['groups'] if line['phase'] <= 5 else group_wire
        group_wire = line['value']['groups']

        # Disables as the buffer managers see them, with the ledger sample
        in_en = port_bits(ledger_config['in_en'], ports)
        out_en = port_bits(ledger_config['out_en'], ports)
        stopped_in = np.flatnonzero(active_in & ~in_en)
        for j in np.flatnonzero(active_out & ~out_en):
            bm.flush_output(j)
            stats['output_disables'] += 1
        for i in stopped_in:
            bm.flush_input(i)
            stats['input_disables'] += 1
        active_in, active_out = in_en, out_en
        for i in range(ports):
            for j in bm.flush_pending[i]:
                if in_en[i] and out_en[j]:
                    raise SystemExit(f'slot {slot}: edge ({i}, {j}) enabled before its flush')

        # Egress drains and credit returns
        returns = late_returns.copy()
        late_returns[:] = 0
        credit_events = [0] * ports
        for j in range(ports):
            if in_range and drain[slot, j] and egress_count[j] > 0:
                egress_count[j] -= 1
                credit_events[j] = 1
                if return_phase[slot, j] == 7:
                    late_returns[j] += 1
                else:
                    returns[j] += 1

        # Buffer manager: enqueue, dequeue of the previous grant, events
        arrivals = [None] * ports
        enq_edges = [None] * ports
        mcast_cells = [None] * ports
        for i in range(ports):
            cell = offered[slot][i] if in_range else None
            if cell is None:
                continue
            stats['offered'] += 1
            stats['mc_offered'] += isinstance(cell, dict)

            # The rest of a multicast packet cut by a disable goes too
            if isinstance(cell, dict):
                discarding[i] = (not in_en[i]) or (discarding[i] and cell['cont'] == 1)
                if discarding[i]:
                    stats['discarded'] += 1
                    continue
            elif not (in_en[i] and out_en[cell[0]]):
                discarding[i] = False
                stats['discarded'] += 1
                continue
            else:
                discarding[i] = False
            if bm.stored[i] >= cells_cap:
                stats['refused'] += 1
                continue
            if isinstance(cell, dict):
                stats['mc_accepted'] += 1
                stats['accepted'] += 1
                arrivals[i] = cell
                mcast_cells[i] = dict(cell, slot=slot)
                continue
            j, cls = cell
            stats['accepted'] += 1
            arrivals[i] = cell
            bm.fifo[i][j][cls].append(slot)
            bm.stored[i] += 1
            enq_edges[i] = j
        deq_edges = [None] * ports
        for i in range(ports):
            pending = bm.pending[i]
            bm.pending[i] = None
            if pending is None:
                continue
            j, cls, blocked_null = pending
            if cls is not None and not bm.fifo[i][j][cls]:
                cls = None
            if cls is None:
                deq_edges[i] = (j, 1)
                stats['null'] += 1
                stats['null_blocked' if blocked_null else 'null_flushed'] += 1
            else:
                bm.fifo[i][j][cls].popleft()
                bm.stored[i] -= 1
                deq_edges[i] = (j, 0)
                stats['served'] += 1
        enq = [None if j is None else (j, bm.head_ts(i, j, slot)) for i, j in enumerate(enq_edges)]
        deq = [None if d is None else (d[0], d[1], bm.head_ts(i, d[0], slot))
               for i, d in enumerate(deq_edges)]

        # One flush event per input, after the head timestamps of the events
        flush = []
        for i in range(ports):
            stored = int(bm.stored[i])
            j = bm.flush_step(i, presented[i])
            flush.append(None if j is None else int(j))
            if j is not None:
                stats['flushes'] += 1
                stats['flushed_cells'] += stored - int(bm.stored[i])

        # Eligible counts of the events of this slot, with an older copy
        cells = bm.queue_cells()
        counted = slot - ELIG_COPY_LAG
        elig = eligible_counts(cells, block[counted] if counted >= 0
                               else np.zeros((ports, NUM_CLASSES), bool))

        # Class pick for the grants of this slot, over the unblocked classes
        picks = [None] * ports
        for i, j in enumerate(presented):
            if j is not None:
                cls = bm.pick(i, j, ledger_config['class_weight'], block[slot][j])
                blocked_null = cls is None and cells[i, j].any()
                bm.pending[i] = (j, cls, blocked_null)
                picks[i] = (j, cls, blocked_null)
                stats['grants'] += 1
                # Only a class blocked since the copy of the count can leave a counted edge empty
                older = slot - 1 - ELIG_COPY_LAG
                risen = block[slot][j] & ~block[older][j] if older >= 0 else block[slot][j]
                if blocked_null and not (risen & (cells[i, j] > 0)).any():
                    stats['null_outside_window'] += 1

        # Multicast heads after the update, and the credits of multicast copies
        new_heads = []
        for i in range(ports):
            kind = presented_fill['kind'][i]
            leaving = kind == GRANT_RELEASE or (kind == GRANT_MULTICAST and presented_fill['free'][i])
            before = list(bm.heads[i])
            bm.multicast_update(i, mcast_cells[i], presented_fill['mc_class'][i] if leaving else None,
                                head_groups)
            if i in stopped_in:
                stored = int(bm.stored[i])
                bm.flush_multicast(i)
                stats['flushed_cells'] += stored - int(bm.stored[i])
                stats['flushed_mc_cells'] += stored - int(bm.stored[i])
            new_heads.extend((i, cls) for cls, head in enumerate(bm.heads[i])
                             if head is not None and head is not before[cls])
            for cls, head in enumerate(bm.heads[i]):
                if (head is not None and head is not before[cls] and head['cell']['cont']
                        and head['fanout'] != head_groups[head['cell']['group']]):
                    stats['group_changed_in_packet'] += 1
            for j in range(ports):
                if (presented_fill['copies'][i] >> j) & 1:
                    sched.credit[j] -= 1
        heads = [list(row) for row in bm.heads]
        sched.heads = heads

        # XOFF from the cells of each class after the update
        held = bm.class_cells(cells)

        # Marking decisions of the slot, on the depths after its update
        decisions = []
        for i, pick in enumerate(picks):
            if pick is not None and pick[1] is not None:
                j, cls, _ = pick
                queue = bm.fifo[i][j][cls]
                decisions.append((i, cls, UNICAST, len(queue), j, queue[0]))
        for i, cls in new_heads:
            queue = bm.mqueue[i][cls]
            decisions.append((i, cls, MULTICAST, len(queue), None, queue[0]['slot']))
        decided = []
        for i, cls, kind, q, j, enqueued in decisions:
            n = int(held[i, cls])
            r = int(marking.state[i])
            mark, by_queue, by_class = mark_decision(line['value'], cls, q, n, r)
            decided.append(MarkDecision(slot, i, cls, kind, q, n, r, mark, by_queue, by_class,
                                        j, enqueued))
            if in_range:
                marked_cells[i] += mark
        if sink is None and in_range:
            marks.extend(decided)

        level = xoff_update(xoff, held, line['value'], in_en)
        rising = level & ~xoff
        xoff = level
        if in_range:
            stats['xoff_slots'] += int(xoff.any(axis=1).sum())
            stats['xoff_rises'] += int(rising.sum())

        # Ledger, snapshot k + 1 and computation k
        next_snapshot = sched.ledger_update(slot, enq, deq, presented, returns, ledger_config,
                                            flush, elig, block[slot])
        credit_zero = [int(c == 0) for c in sched.credit]
        snapshot = sched.snapshot
        result = sched.compute(slot, next_snapshot)

        chosen_index = result['chosen_index']
        sums = result['sums']
        if chosen_index == random_index:
            stats['chosen_random'] += 1
        elif chosen_index > random_index:
            stats['chosen_greedy'] += 1
        elif chosen_index != 0:
            stats['chosen_searcher'] += 1
        if chosen_index != 0:
            if result['raw_sums'][0] >= result['raw_sums'][chosen_index]:
                stats['r1_flips'] += 1
            if result['held_zero_credit']:
                stats['creditless_held_lost'] += 1
        fill = result['fill']
        if in_range:
            stats['round_grants'] += fill['round']
            stats['aged_heads'] += fill['aged']
            stats['reserved_outputs'] += fill['reserved']
            stats['reserved_from_matching'] += fill['stolen']
            stats['release_while_matched'] += fill['preempted']
            stats['passed_over'] += fill['passed_over']
            stats['blocked_waits'] += fill['blocked_waits']
            stats['mc_grants'] += fill['kind'].count(GRANT_MULTICAST)
            stats['releases'] += fill['kind'].count(GRANT_RELEASE)
            stats['mc_free'] += sum(fill['free'])
            stats['mc_copies'] += sum(bin(mask).count('1') for mask in fill['copies'])
        rivals = [c for c in range(1, len(sums)) if sums[c] == sums[0]]
        if chosen_index == 0 and rivals:
            stats['ties'] += 1
            if sums[0] > 0 and any(result['candidates'][c] != result['candidates'][0]
                                   for c in rivals):
                stats['tie_nonzero'] += 1

        # Crossbar selects of this slot and egress arrivals
        xsel = select_history[slot - 2] if slot >= 2 else [None] * ports
        for j in range(ports):
            if xsel[j] is not None:
                egress_count[j] += 1
        assert (egress_count <= EGRESS_FIFO_CELLS).all(), f'egress overflow in slot {slot}'

        selects = [None] * ports
        for i in range(ports):
            if presented[i] is not None:
                selects[presented[i]] = i
            for j in range(ports):
                if (presented_fill['copies'][i] >> j) & 1:
                    assert selects[j] is None, f'two grants of output {j} in slot {slot}'
                    selects[j] = i
        select_history.append(selects)
        record = {
            'arrivals': arrivals, 'enq': enq, 'deq': deq, 'flush': flush,
            'grants': list(presented),
            'grant_kind': list(presented_fill['kind']), 'grant_free': list(presented_fill['free']),
            'grant_class': list(presented_fill['mc_class']),
            'heads': heads,
            'xsel': xsel, 'snapshot': snapshot, 'result': result, 'line': line,
            'credit_events': credit_events, 'credit_zero': credit_zero,
            'stored': int(bm.stored.sum()),
            'block': block[slot], 'elig': elig, 'picks': picks, 'xoff': xoff,
            'held': held, 'marks': decided,
            'offered': sum(cell is not None for cell in offered[slot]) if in_range else 0,
        }
        if sink is None:
            records.append(record)
        elif in_range:
            sink(slot, record)
        presented = result['grants']
        presented_fill = fill
        sched.end_of_slot(line['seed_load'], line['value']['rnd_seed'],
                          line['value']['search_seed'])
        marking.end_of_slot(line['seed_load'], line['value']['mark_seed'])

    stats['slots'] = slots
    stats['searchers'] = searchers
    stats['greedy'] = int(greedy_on)
    return {'records': records[:slots], 'drain': drain, 'phase': return_phase,
            'stats': stats, 'ports': ports, 'slots': slots, 'searchers': searchers,
            'candidates': searchers + 2 + int(greedy_on), 'marks': marks,
            'marked_cells': marked_cells}

# =============================================================================
# Scheduler vector files
# =============================================================================


def hex_lines(path, values, digits):
    with open(path, 'w') as handle:
        handle.writelines(f'{value:0{digits}x}\n' for value in values)


def config_word(line):
    value = line['value']
    word = value['in_en'] & ((1 << 64) - 1)
    word |= (value['out_en'] & ((1 << 64) - 1)) << 64
    word |= value['class_weight'] << 128
    word |= value['age_threshold'] << 144
    word |= value['age_boost'] << 160
    word |= value['weight_mode'] << 168
    word |= line['phase'] << 169
    word |= line['seed_load'] << 172
    word |= line['seed_phase'] << 173
    word |= value['rnd_seed'] << 176
    word |= value['search_seed'] << 208
    word |= value['mc_age_threshold'] << 240
    return word


def head_word(head):
    if head is None:
        return 0
    return 1 | ((head['slot'] % TS_MOD) << 16) | (head['fanout'] << 64)


def write_sched_vectors(run, out):
    ports, slots = run['ports'], run['slots']
    records = run['records']
    os.makedirs(out, exist_ok=True)

    candidates = run['candidates']
    hex_lines(os.path.join(out, 'meta.hex'), [ports, slots, candidates], 8)
    hex_lines(os.path.join(out, 'config.hex'), (config_word(r['line']) for r in records), 64)

    arrivals = []
    qevt = []
    egress = []
    grants = []
    xsel = []
    mchead = []
    snapshot = []
    compute = []
    compute_row = []
    for slot, record in enumerate(records):
        for i in range(ports):
            cell = record['arrivals'][i]
            if cell is None:
                arrivals.append(0)
            elif isinstance(cell, dict):
                arrivals.append(1 | (cell['cls'] << 1) | (1 << 3) | (cell['cont'] << 4)
                                | (cell['group'] << 8))
            else:
                arrivals.append(1 | (cell[1] << 1) | (cell[0] << 8))
            word = 0
            if record['enq'][i] is not None:
                j, head = record['enq'][i]
                word |= 1 | (j << 8) | (head << 16)
            if record['deq'][i] is not None:
                j, null, head = record['deq'][i]
                word |= (1 << 32) | (null << 33) | (j << 40) | (head << 48)
            if record['flush'][i] is not None:
                word |= (1 << 64) | (record['flush'][i] << 72)
            qevt.append(word)
            grant = record['grants'][i]
            grants.append((0 if grant is None else grant) | (record['grant_kind'][i] << 8)
                          | (record['grant_free'][i] << 12) | (record['grant_class'][i] << 13))
            mchead.append(sum(head_word(head) << (128 * cls)
                              for cls, head in enumerate(record['heads'][i])))
        for j in range(ports):
            word = int(run['phase'][slot, j]) | (int(run['drain'][slot, j]) << 3)
            word |= record['credit_events'][j] << 4
            word |= record['credit_zero'][j] << 5
            egress.append(word)
            source = record['xsel'][j]
            xsel.append(0 if source is None else 0x100 | source)
        for i in range(ports):
            row = record['snapshot'][i]
            snapshot.append(int.from_bytes(bytes(int(w) for w in row), 'little'))
        result = record['result']
        word = result['chosen_index']
        for c, total in enumerate(result['sums']):
            word |= total << (16 * c + 16)
        compute.append(word)
        for i in range(ports):
            word = (result['chosen'][i] | (result['corrected_valid'][i] << 8)
                    | (result['corrected_output'][i] << 16)
                    | (result['corrected_weight'][i] << 24))
            for c, candidate in enumerate(result['candidates']):
                word |= candidate[i] << (8 * c + 32)
            compute_row.append(word)

    hex_lines(os.path.join(out, 'arrivals.hex'), arrivals, 4)
    hex_lines(os.path.join(out, 'qevt.hex'), qevt, 20)
    hex_lines(os.path.join(out, 'egress.hex'), egress, 2)
    hex_lines(os.path.join(out, 'grant.hex'), grants, 4)
    hex_lines(os.path.join(out, 'xsel.hex'), xsel, 4)
    hex_lines(os.path.join(out, 'mchead.hex'), mchead, 128)
    hex_lines(os.path.join(out, 'snapshot.hex'), snapshot, 2 * ports)
    hex_lines(os.path.join(out, 'compute.hex'), compute, 64)
    hex_lines(os.path.join(out, 'compute_row.hex'), compute_row, 32)

    # Blocked matrix, eligible counts, class picks and XOFF
    block = []
    elig = []
    picks = []
    xoff = []
    for record in records:
        block.append(sum(1 << int(NUM_CLASSES * o + c) for o, c in zip(*np.nonzero(record['block']))))
        for i in range(ports):
            elig.append(sum(int(e) << (2 * o) for o, e in enumerate(record['elig'][i])))
            pick = record['picks'][i]
            if pick is None:
                picks.append(0)
            else:
                _, cls, _ = pick
                picks.append(1 | ((cls or 0) << 1) | ((cls is None) << 3))
            xoff.append(sum(int(bit) << c for c, bit in enumerate(record['xoff'][i])))
    hex_lines(os.path.join(out, 'block.hex'), block, ports)
    hex_lines(os.path.join(out, 'elig.hex'), elig, max(1, ports // 2))
    hex_lines(os.path.join(out, 'pick.hex'), picks, 1)
    hex_lines(os.path.join(out, 'xoff.hex'), xoff, 1)

    stats = run['stats']
    with open(os.path.join(out, 'summary.txt'), 'w') as handle:
        for key in sorted(stats):
            handle.write(f'{key:24s} {stats[key]}\n')
    return stats

# =============================================================================
# Quality files in the format of the quality harness
# =============================================================================


def run_quality(args, ports, out):
    os.makedirs(out, exist_ok=True)
    searchers = SEARCHERS[ports] if args.searchers is None else args.searchers
    greedy_on = searchers > 0 if args.greedy is None else bool(args.greedy)
    matrix_file = open(os.path.join(out, 'matrices.bin'), 'wb')
    compute_file = open(os.path.join(out, 'compute.txt'), 'w')
    slot_file = open(os.path.join(out, 'slots.txt'), 'w')
    compute_file.write(f'# ports {ports} slots {args.slots} load {args.load:f} '
                       f'traffic {args.traffic} seed {args.seed} '
                       f'candidates {searchers + 2 + int(greedy_on)}\n')

    def sink(slot, record):
        result = record['result']
        matrix = np.array(record['snapshot'], np.uint8)
        for i in range(ports):
            if result['corrected_valid'][i]:
                matrix[i, result['corrected_output'][i]] = result['corrected_weight'][i]
        matrix_file.write(matrix.tobytes())
        words = [slot] + result['sums'] + [result['chosen_index']] + result['chosen']
        compute_file.write(' '.join(str(w) for w in words) + '\n')
        served = sum(1 for d in record['deq'] if d is not None and not d[1])
        accepted = sum(1 for a in record['arrivals'] if a is not None)
        grants = sum(1 for g in record['grants'] if g is not None)
        slot_file.write(f'{slot} {record["offered"]} {accepted} {served} {grants} '
                        f'{record["stored"]}\n')

    run = run_scheduler(args, ports, args.slots, np.random.default_rng(args.seed), sink)
    for handle in (matrix_file, compute_file, slot_file):
        handle.close()
    return run['stats']

# =============================================================================
# Packet-level model of the whole block
# =============================================================================

BASIC_COUNTERS = ('RX_PACKETS', 'RX_DROPS', 'TX_PACKETS', 'TX_ERRORS')
EXTENDED_COUNTERS = ('RX_BYTES_LO', 'RX_BYTES_HI', 'RX_MCAST_PACKETS', 'RX_DROP_DEST',
                     'RX_DROP_FORMAT', 'RX_DROP_DISABLED', 'RX_DROP_GROUP', 'RX_CELLS',
                     'BUF_CELLS', 'BUF_HWM', 'TX_BYTES_LO', 'TX_BYTES_HI', 'TX_MCAST_PACKETS',
                     'EGR_FIFO_HWM', 'TX_NO_CREDIT_SLOTS', 'TX_NULL_CELLS')
COUNTER_NAMES = BASIC_COUNTERS + EXTENDED_COUNTERS
NUM_GROUPS = 64
ADDR_OUTPUT_ENABLE_LO = 0x0048
ADDR_OUTPUT_ENABLE_HI = 0x004C
ADDR_GROUP = 0x0800
ADDR_PAUSE_ENABLE_LO = 0x0070
ADDR_PAUSE_ENABLE_HI = 0x0074
ADDR_CLASS_LIMIT     = 0x0078
ADDR_WATCHDOG_SLOTS  = 0x007C
ADDR_XOFF_THRESHOLD  = 0x0080
ADDR_XON_THRESHOLD   = 0x0084
PFC_ADDRESSES = ((ADDR_PAUSE_ENABLE_LO, ADDR_PAUSE_ENABLE_HI, ADDR_CLASS_LIMIT, ADDR_WATCHDOG_SLOTS)
                 + tuple(ADDR_XOFF_THRESHOLD + 8 * c for c in range(NUM_CLASSES))
                 + tuple(ADDR_XON_THRESHOLD + 8 * c for c in range(NUM_CLASSES)))


def length_sampler(spec, rng):
    parts = spec.split(':')
    if parts[0] == 'fixed':
        size = int(parts[1])
        return lambda: size
    if parts[0] == 'uniform':
        low, high = int(parts[1]), int(parts[2])
        return lambda: int(rng.integers(low, high + 1))
    if parts[0] == 'imix':
        sizes = np.array([64] * 7 + [594] * 4 + [1518])
        return lambda: int(sizes[rng.integers(0, len(sizes))])
    if parts[0] == 'mixed':
        # Half IMIX, half uniform over the range, so short and long packets meet
        low, high = int(parts[1]), int(parts[2])
        sizes = np.array([64] * 7 + [594] * 4 + [1518])
        return lambda: (int(sizes[rng.integers(0, len(sizes))]) if rng.random() < 0.5
                        else int(rng.integers(low, high + 1)))
    raise SystemExit(f'unknown length distribution {spec}')


def port_list(text, ports):
    if not text:
        return []
    values = sorted(set(int(x) for x in text.split(',')))
    if any(not 0 <= v < ports for v in values):
        raise SystemExit(f'port list {text} names a port the build does not have')
    return values


def group_table(args):
    """Group masks before traffic, and the writes made while it runs."""
    groups = {}
    for item in args.group or []:
        group, mask = item.split(':')
        groups[int(group)] = parse_int(mask) & ((1 << 64) - 1)
    writes = []
    for item in args.write or []:
        cycle, address, data = (int(x, 0) for x in item.split(':'))
        if address & 3 or not 0 <= cycle < 1 << 16 or not 0 <= data <= MASK32:
            raise SystemExit(f'--write {item} is malformed')
        writes.append((cycle, address, data))
    return groups, writes


ENABLE_AFTER_DONE = 0xFFFF
ENABLE_NEVER = 0xFFFE


def disable_sequences(args, ports):
    """Port disables under traffic as (cycle, kind, port, enable delay). The
    delay counts cycles from the disable write to the enable write, or is
    ENABLE_AFTER_DONE or ENABLE_NEVER."""
    sequences = []
    for item in args.disable or []:
        parts = item.split(':')
        if len(parts) != 4 or parts[0] not in ('input', 'output'):
            raise SystemExit(f'--disable {item} is malformed')
        port, cycle = int(parts[1], 0), int(parts[2], 0)
        if parts[3] == 'done':
            after = ENABLE_AFTER_DONE
        elif parts[3] == 'never':
            after = ENABLE_NEVER
        else:
            after = int(parts[3], 0)
            if not 0 < after < ENABLE_NEVER:
                raise SystemExit(f'--disable {item}: enable delay out of range')
        if not 0 <= port < ports or not 0 <= cycle < 1 << 32:
            raise SystemExit(f'--disable {item} names a port or cycle out of range')
        sequences.append((cycle, 1 if parts[0] == 'output' else 0, port, after))
    return sorted(sequences)


def single_flows(args, ports):
    """Inputs whose unicast packets all go to one output, by input."""
    flows = {}
    for item in args.flow or []:
        parts = item.split(':')
        if len(parts) != 2:
            raise SystemExit(f'--flow {item} is malformed')
        source, dest = int(parts[0], 0), int(parts[1], 0)
        if not 0 <= source < ports or not 0 <= dest < ports or source in flows:
            raise SystemExit(f'--flow {item} names a port out of range or a second flow')
        flows[source] = dest
    return flows


def class_destinations(args, ports):
    """--class-dest CLASS:OUTPUT, unicast packets of a class sent to one output."""
    table = {}
    for item in args.class_dest or []:
        cls, dest = (int(x, 0) for x in item.split(':'))
        if not (0 <= cls < NUM_CLASSES and 0 <= dest < ports):
            raise SystemExit(f'--class-dest {item} is out of range')
        table[cls] = dest
    return table


def make_packets(args, rng, ports):
    length = length_sampler(args.lengths, rng)
    single = single_flows(args, ports)
    disabled = set(port_list(args.disable_output, ports))
    held = set(port_list(args.held_output, ports))
    senders = port_list(args.inputs, ports) if args.inputs else list(range(ports))
    groups, _ = group_table(args)
    mcast_groups = [int(x) for x in args.mcast_groups.split(',')] if args.mcast_groups \
        else list(range(NUM_GROUPS))
    bytes_per_cycle = args.load * PORT_BYTES_PER_CYCLE
    budget = args.slots * SLOT_CYCLES
    class_dest = class_destinations(args, ports)
    mcast_inputs = parse_int(args.mcast_inputs) if args.mcast_inputs else (1 << ports) - 1
    flows = cell_flows(args, ports) if args.traffic == 'flows' else None
    if flows is not None:
        senders = [p for p in range(ports) if flows[p]]
        if any(start for row in flows for start, *_ in row):
            raise SystemExit('top-level cell flows all start with the traffic')
    packets = []
    for p in senders:
        cycles = 0
        debt = 0.0
        n = 0
        order = []
        while cycles < budget:
            size = length()
            beats = -(-size // BEAT_BYTES)
            if flows is not None:
                # The input sends at the summed load of its open flows and stops after the last
                active = [flow for flow in flows[p] if flow[0] <= cycles // SLOT_CYCLES < flow[1]]
                if not active:
                    break
                total = sum(flow[2] for flow in active)
                bytes_per_cycle = total * PORT_BYTES_PER_CYCLE
                draw = rng.random() * total
                for _, _, load, flow_dest, flow_cls in active:
                    dest, flow_class = flow_dest, flow_cls
                    if draw < load:
                        break
                    draw -= load
            elif args.traffic == 'uniform':
                dest = int(rng.integers(0, ports))
            elif args.traffic == 'permutation':
                # Each input walks a fresh random permutation of the outputs
                if not order:
                    order = [int(x) for x in rng.permutation(ports)]
                dest = order.pop()
            elif args.traffic == 'diagonal':
                dest = p if rng.random() < 2.0 / 3.0 else (p + 1) % ports
            elif args.traffic == 'incast':
                dest = args.hot % ports
            elif args.traffic == 'hotspot':
                # Half of every input's packets go to the hot output
                dest = args.hot % ports if rng.random() < 0.5 else int(rng.integers(0, ports))
            else:
                raise SystemExit(f'traffic {args.traffic} has no top-level form')
            if p in single:
                dest = single[p]
            cls = int(rng.integers(0, NUM_CLASSES)) if args.classes == 'all' else int(args.classes)
            if flows is not None:
                cls = flow_class
            elif cls in class_dest:
                dest = class_dest[cls]
            mcast = 0
            error_beat = 0xFF
            # The error beat field holds beats 0 to 254, 0xFF meaning none
            error_beats = min(beats, 0xFF)
            kind = rng.random()
            if kind < args.mcast_rate and (cycles < args.mcast_start
                                           or not (mcast_inputs >> p) & 1):
                kind = 1.0
            if kind < args.mcast_rate:
                mcast = 1
                dest = mcast_groups[int(rng.integers(0, len(mcast_groups)))]
                if args.format_error_rate and rng.random() < args.format_error_rate \
                        and groups.get(dest, 0) & ((1 << ports) - 1):
                    error_beat = int(rng.integers(0, error_beats))
            elif kind < args.mcast_rate + args.dest_error_rate:
                dest = int(rng.integers(ports, 64)) if ports < 64 else dest
            elif kind < args.mcast_rate + args.dest_error_rate + args.format_error_rate:
                if dest not in disabled:
                    error_beat = int(rng.integers(0, error_beats))
            if not mcast and dest in held:
                raise SystemExit(f'unicast packet to held output {dest}')
            debt += size / bytes_per_cycle - beats
            idle = min(max(int(debt), 0), 255)
            debt -= idle
            packets.append({'port': p, 'n': n, 'length': size, 'dest': dest, 'cls': cls,
                            'mcast': mcast, 'error_beat': error_beat, 'idle': idle,
                            'disabled': dest in disabled and not mcast and dest < ports})
            cycles += idle + beats
            n += 1
    return packets, disabled


def fanouts(packet, ports, groups, written, excluded):
    """Outputs that may receive the packet: one list, or two when its group is
    written while traffic runs (the old and the new table entry)."""
    build = (1 << ports) - 1
    masks = [groups.get(packet['dest'], 0) & build]
    if packet['dest'] in written:
        masks.append(written[packet['dest']] & build)
    return [[j for j in range(ports) if mask >> j & 1 and j not in excluded] for mask in masks]


def ingress_outcome(packet, ports, groups=None, written=None, excluded=()):
    """Fate at the ingress: (kind, drop cause, bytes placed, error, fanouts)."""
    groups = groups or {}
    written = written or {}
    cause = None
    outputs = []
    if packet['mcast']:
        build = (1 << ports) - 1
        if packet['dest'] in written:
            if not groups.get(packet['dest'], 0) & build or not written[packet['dest']] & build:
                raise SystemExit('a group written under traffic must hold outputs before and after')
        elif not groups.get(packet['dest'], 0) & build:
            cause = 'group'
        outputs = fanouts(packet, ports, groups, written, excluded)
    elif packet['dest'] >= ports:
        cause = 'dest'
    elif packet['disabled']:
        cause = 'disabled'
    else:
        outputs = [[packet['dest']]]
    if cause and packet['error_beat'] != 0xFF:
        raise SystemExit(f'packet {packet["n"]} of input {packet["port"]} has two drop causes')
    if cause:
        return ('drop', cause, 0, 0, [])
    if packet['error_beat'] == 0:
        return ('drop', 'format', 0, 0, [])
    if packet['error_beat'] != 0xFF:
        return ('pass', 'format', BEAT_BYTES * packet['error_beat'], 1, outputs)
    return ('pass', None, packet['length'], 0, outputs)


def segment_and_reassemble(packets, ports, outcomes=None, layout=None):
    """Cells by the packing rules, then egress contexts, as a cross-check.
    Multicast cells follow the first fanout of their packet. layout, when
    given, takes the index of the cell that holds the first byte of every
    packet ('first', keyed by input and packet number) and the cells of every
    input and class ('cells')."""
    if outcomes is None:
        outcomes = [ingress_outcome(packet, ports) for packet in packets]
    if layout is None:
        layout = {}
    layout['first'] = {}
    layout['cells'] = np.zeros((ports, NUM_CLASSES), np.int64)
    queues = {}
    cells_per_input = [0] * ports
    for p in range(ports):
        open_cell = None

        def close(cell):
            queues.setdefault(cell['queue'], []).append(cell)
            cells_per_input[p] += 1
            layout['cells'][p, cell['key'][2]] += 1

        for packet, outcome in zip(packets, outcomes):
            if packet['port'] != p:
                continue
            fate, _, size, error, outputs = outcome
            if fate == 'drop':
                continue
            mcast = packet['mcast']
            key = (mcast, packet['dest'], packet['cls'])
            queue = ('m', packet['cls'], p) if mcast else ('u', packet['dest'], packet['cls'], p)
            if open_cell is not None and open_cell['key'] != key:
                close(open_cell)
                open_cell = None
            placed = 0
            cont = 0
            while placed < size:
                if open_cell is None:
                    open_cell = {'key': key, 'queue': queue, 'bytes': 0, 'ends': [],
                                 'cont': cont, 'outputs': outputs[0],
                                 'index': cells_per_input[p]}
                if placed == 0:
                    layout['first'][(p, packet['n'])] = open_cell['index']
                take = min(PAYLOAD_BYTES - open_cell['bytes'], size - placed)
                open_cell['bytes'] += take
                placed += take
                if placed == size:
                    open_cell['ends'].append((open_cell['bytes'] - 1, error, packet['n']))
                full = open_cell['bytes'] == PAYLOAD_BYTES or len(open_cell['ends']) == MAX_ENDS
                if mcast and open_cell['cont'] and open_cell['ends']:
                    full = True
                if full:
                    close(open_cell)
                    open_cell = None
                    cont = 1 if placed < size else 0
        if open_cell is not None:
            close(open_cell)

    # Every output of a cell's fanout takes it into the context of its queue
    contexts = {}
    for queue, cells in queues.items():
        for cell in cells:
            for out in cell['outputs']:
                contexts.setdefault((out,) + queue, []).append(cell)

    delivered = []
    terminations = 0
    orphans = 0
    for context, cells in contexts.items():
        out = context[0]
        mcast = 1 if context[1] == 'm' else 0
        cls, source = context[-2], context[-1]
        in_packet = False
        count = 0
        for cell in cells:
            ends = cell['ends']
            position = 0
            if not cell['cont'] and in_packet:
                terminations += 1
                in_packet = False
                count = 0
            if cell['cont'] and not in_packet:
                orphans += 1
                if not ends:
                    continue
                position = ends[0][0] + 1
                ends = ends[1:]
            for offset, error, n in ends:
                count += offset + 1 - position
                delivered.append((out, cls, source, mcast, n, count, error))
                position = offset + 1
                count = 0
            count += cell['bytes'] - position
            in_packet = cell['bytes'] > position
    return delivered, terminations, orphans, cells_per_input


def run_top(args, ports, rng):
    packets, disabled = make_packets(args, rng, ports)
    groups, writes = group_table(args)
    held = set(port_list(args.held_output, ports))

    # Writes under traffic: group entries, and output disables of held outputs only
    written = {}
    for _, address, data in writes:
        if ADDR_GROUP <= address < ADDR_GROUP + 8 * NUM_GROUPS:
            group = (address - ADDR_GROUP) // 8
            old = written.get(group, groups.get(group, 0))
            shift = 32 if address & 4 else 0
            written[group] = (old & ~(MASK32 << shift)) | (data << shift)
        elif address in PFC_ADDRESSES or address in MARK_ADDRESSES:
            pass
        elif address in (ADDR_OUTPUT_ENABLE_LO, ADDR_OUTPUT_ENABLE_HI):
            base = 32 if address == ADDR_OUTPUT_ENABLE_HI else 0
            for j in range(base, min(base + 32, ports)):
                if not data >> (j - base) & 1 and j not in held and j not in disabled:
                    raise SystemExit(f'output {j} is disabled under traffic but not held')
        else:
            raise SystemExit(f'--write to {address:#06x} has no model')

    outcomes = [ingress_outcome(packet, ports, groups, written, held | disabled)
                for packet in packets]

    # A packet of a disabled input, or its copy at a disabled output, may be
    # dropped, cut by a termination or delivered whole, depending on timing
    sequences = disable_sequences(args, ports)
    cut_inputs = {port for _, kind, port, _ in sequences if kind == 0}
    cut_outputs = {port for _, kind, port, _ in sequences if kind == 1}
    if cut_outputs & (held | disabled):
        raise SystemExit('a held or disabled output is not disabled again under traffic')
    expected = []
    direct = []
    low = [[0] * len(COUNTER_NAMES) for _ in range(ports)]
    high = [[0] * len(COUNTER_NAMES) for _ in range(ports)]
    index = {name: k for k, name in enumerate(COUNTER_NAMES)}
    rx_bytes = [0] * ports
    beats_placed = [0] * ports
    truncated = [0] * ports
    out_bytes_low = [0] * ports
    out_bytes_high = [0] * ports

    def count(port, name, sure, maybe=0):
        low[port][index[name]] += sure
        high[port][index[name]] += sure + maybe

    rx_bytes_low = [0] * ports
    rx_cells_loose = [False] * ports
    for packet, (fate, cause, size, error, outputs) in zip(packets, outcomes):
        p = packet['port']
        either = set().union(*outputs)
        # Drop for an inactive input, or for a unicast output that is inactive
        # when the first beat arrives
        loose = p in cut_inputs or (not packet['mcast'] and either & cut_outputs)
        if loose:
            rx_cells_loose[p] = True
        if error and loose:
            # A disable before the bad beat makes it a DISABLED drop
            count(p, 'RX_DROPS', 1)
            count(p, 'RX_DROP_FORMAT', 0, 1)
            count(p, 'RX_DROP_DISABLED', 0, 1)
        elif fate == 'drop' or error:
            count(p, 'RX_DROPS', 1)
            count(p, 'RX_DROP_' + cause.upper(), 1)
        elif loose:
            count(p, 'RX_PACKETS', 0, 1)
            count(p, 'RX_DROPS', 0, 1)
            count(p, 'RX_DROP_DISABLED', 0, 1)
            if packet['mcast']:
                count(p, 'RX_MCAST_PACKETS', 0, 1)
        else:
            count(p, 'RX_PACKETS', 1)
            if packet['mcast']:
                count(p, 'RX_MCAST_PACKETS', 1)
        if fate == 'drop':
            continue
        rx_bytes[p] += size
        if not loose:
            rx_bytes_low[p] += size
        beats_placed[p] += -(-size // BEAT_BYTES)
        truncated[p] += error
        every = set(outputs[0]).intersection(*outputs[1:])
        for out in sorted(either):
            sure = 1 if out in every else 0
            maybe = 1 - sure
            cut = 1 if p in cut_inputs or out in cut_outputs else 0
            if cut:
                # Whole, absent, or ended by a termination beat
                count(out, 'TX_PACKETS', 0, 0 if error else 1)
                count(out, 'TX_ERRORS', 0, 1)
                if packet['mcast']:
                    count(out, 'TX_MCAST_PACKETS', 0, 1)
                out_bytes_high[out] += size
            else:
                count(out, 'TX_ERRORS' if error else 'TX_PACKETS', sure, maybe)
                if packet['mcast']:
                    count(out, 'TX_MCAST_PACKETS', sure, maybe)
                out_bytes_low[out] += size * sure
                out_bytes_high[out] += size
            expected.append((out, packet['cls'], p, packet['mcast'], packet['n'], size, error,
                             maybe, cut))
        for out in outputs[0]:
            direct.append((out, packet['cls'], p, packet['mcast'], packet['n'], size, error))

    layout = {}
    delivered, terminations, orphans, cells = segment_and_reassemble(packets, ports, outcomes,
                                                                     layout)
    direct = sorted(direct)
    rebuilt = sorted(delivered)
    if direct != rebuilt or terminations or orphans:
        raise SystemExit('packet model: cell reassembly disagrees with the ingress outcome')

    # Byte counters are exact, split into words; levels and marks get the
    # bounds that the specification implies
    cell_capacity = CELLS_PER_INPUT[ports]
    cells_to = [0] * ports
    beats_to = [0] * ports
    for packet, (fate, _, size, _, outputs) in zip(packets, outcomes):
        if fate == 'pass':
            for out in set().union(*outputs):
                cells_to[out] += -(-size // PAYLOAD_BYTES) + 1
                beats_to[out] += -(-size // BEAT_BYTES)
    # A source that honours XOFF reorders its packets across classes, so the
    # cells of an input can pack tighter than in file order: a cell still
    # holds at most 240 bytes and four packet ends of one key
    honour = parse_int(args.honour_xoff) if args.honour_xoff else 0
    packed = [dict() for _ in range(ports)]
    for packet, (fate, _, size, _, _) in zip(packets, outcomes):
        if fate != 'drop':
            key = (packet['mcast'], packet['dest'], packet['cls'])
            total, ends = packed[packet['port']].get(key, (0, 0))
            packed[packet['port']][key] = (total + size, ends + 1)
    for p in range(ports):
        for word, shift in (('RX_BYTES_LO', 0), ('RX_BYTES_HI', 32)):
            low[p][index[word]] = (rx_bytes_low[p] >> shift) & MASK32
            high[p][index[word]] = (rx_bytes[p] >> shift) & MASK32
        if rx_bytes_low[p] >> 32 != rx_bytes[p] >> 32:
            low[p][index['RX_BYTES_LO']], high[p][index['RX_BYTES_LO']] = 0, MASK32
        for word, shift in (('TX_BYTES_LO', 0), ('TX_BYTES_HI', 32)):
            low[p][index[word]] = (out_bytes_low[p] >> shift) & MASK32
            high[p][index[word]] = (out_bytes_high[p] >> shift) & MASK32
        if out_bytes_low[p] >> 32 != out_bytes_high[p] >> 32:
            low[p][index['TX_BYTES_LO']], high[p][index['TX_BYTES_LO']] = 0, MASK32
        # A cell closed early by the timeout only adds cells, at most one per
        # beat, and a truncated packet can add an error end cell after one
        most = cells[p] + beats_placed[p] + truncated[p]
        low[p][index['RX_CELLS']] = 0 if rx_cells_loose[p] else cells[p]
        if (honour >> p) & 1 and not rx_cells_loose[p]:
            low[p][index['RX_CELLS']] = sum(max(-(-total // PAYLOAD_BYTES), -(-ends // 4))
                                            for total, ends in packed[p].values())
        high[p][index['RX_CELLS']] = most
        high[p][index['BUF_HWM']] = min(cell_capacity, most)
        low[p][index['BUF_HWM']] = 1 if cells[p] and not rx_cells_loose[p] else 0
        # Every output that sends a packet has held a cell; none holds more than its FIFO
        low[p][index['EGR_FIFO_HWM']] = 1 if out_bytes_low[p] and p not in held else 0
        high[p][index['EGR_FIFO_HWM']] = EGRESS_FIFO_CELLS
        # Credits reach zero only after 64 cells have been granted to the output
        most_cells = cells_to[p] + beats_to[p]
        if p in held or most_cells >= RESET_CREDITS:
            high[p][index['TX_NO_CREDIT_SLOTS']] = MASK32
        if p in held:
            for name in ('TX_PACKETS', 'TX_ERRORS', 'TX_MCAST_PACKETS', 'TX_BYTES_LO',
                         'TX_BYTES_HI'):
                low[p][index[name]] = high[p][index[name]] = 0
        # Grants in flight to a flushed queue come back as null cells, at any
        # output for an input disable and at the output for an output disable
        if cut_inputs or p in cut_outputs:
            high[p][index['TX_NULL_CELLS']] = MASK32
        if p in cut_outputs:
            low[p][index['EGR_FIFO_HWM']] = 0
            high[p][index['TX_NO_CREDIT_SLOTS']] = MASK32
    # Null cells of blocked classes, from pauses and from the class limit that
    # every output has
    pfc = pfc_expectations(args, ports, packets, outcomes, writes, cut_inputs, cut_outputs)
    for p in range(ports):
        high[p][index['TX_NULL_CELLS']] = max(high[p][index['TX_NULL_CELLS']], pfc['nulls'][p])
    counters = [[(high[p][k] << 32) | low[p][k] for k in range(len(COUNTER_NAMES))]
                for p in range(ports)]
    args.pfc = pfc
    args.marking = mark_expectations(args, ports, packets, outcomes, expected, writes, layout,
                                     rx_cells_loose)
    return packets, expected, counters, disabled, groups, writes, sequences


def mark_register_value(key, data):
    """Marking register as it stores a written word."""
    if key == 'mark_enable':
        return data & MARK_ENABLE_MASK
    if 'limits' in key:
        return data & (MARK_LIMIT_MASK | (MARK_LIMIT_MASK << 16))
    return data & MARK_MASK


def mark_expectations(args, ports, packets, outcomes, expected, writes, layout, loose):
    """Marks that the specification fixes whatever the timing: per class, per
    counter and the cell of every packet's first byte."""
    given = mark_arguments(args)
    config = dict(RESET_CONFIG)
    config.update(given)
    cells_per_input = CELLS_PER_INPUT[ports]

    # A class keeps its outcome only when every register state of the run gives it
    configs = [config]
    for _, address, data in sorted(writes):
        if address in MARK_ADDRESSES:
            config = dict(config)
            config[MARK_ADDRESSES[address]] = mark_register_value(MARK_ADDRESSES[address], data)
            configs.append(config)
    expect = []
    for cls in range(NUM_CLASSES):
        outcomes_of_class = {mark_expectation(c, cls, cells_per_input) for c in configs}
        expect.append(outcomes_of_class.pop() if len(outcomes_of_class) == 1 else 2)

    # Limits and slopes first and the enable last, with a seed load after the seed
    regs = [(mark_address(key), given[key]) for key in MARK_KEYS[2:] if key in given]
    if 'mark_seed' in given:
        regs.append((ADDR_MARK_SEED, given['mark_seed']))
        regs.append((ADDR_CONTROL, 1))
    if 'mark_enable' in given:
        regs.append((ADDR_MARK_ENABLE, given['mark_enable']))

    # Cells at each input: the packing of section 4.2 at least, or the tighter
    # packing of a source that honours XOFF, and at most one more cell per
    # beat for timeout closes and one error end cell per truncated packet
    least = np.array(layout['cells'], np.int64)
    most = np.array(layout['cells'], np.int64)
    packed = {}
    for packet, (fate, _, size, error, _) in zip(packets, outcomes):
        if fate == 'drop':
            continue
        p, cls = packet['port'], packet['cls']
        most[p, cls] += -(-size // BEAT_BYTES) + error
        key = (p, packet['mcast'], packet['dest'], cls)
        total, ends = packed.get(key, (0, 0))
        packed[key] = (total + size, ends + 1)
    honour = parse_int(args.honour_xoff) if args.honour_xoff else 0
    for p in range(ports):
        if (honour >> p) & 1:
            least[p] = 0
    for (p, _, _, cls), (total, ends) in packed.items():
        if (honour >> p) & 1:
            least[p, cls] += max(-(-total // PAYLOAD_BYTES), -(-ends // MAX_ENDS))
    sure = [cls for cls in range(NUM_CLASSES) if expect[cls] == 1]
    possible = [cls for cls in range(NUM_CLASSES) if expect[cls]]
    received = []
    for p in range(ports):
        low = 0 if loose[p] else int(least[p, sure].sum())
        received.append((low, int(most[p, possible].sum())))

    # Packets at each output, counted at the first beat of every copy sent
    sent_low = [0] * ports
    sent_high = [0] * ports
    for out, cls, _, _, _, _, _, maybe, cut in expected:
        if expect[cls]:
            sent_high[out] += 1
            sent_low[out] += expect[cls] == 1 and not maybe and not cut
    counters = [(received[p], (sent_low[p], sent_high[p])) for p in range(ports)]
    return {'expect': expect, 'regs': regs, 'counters': counters, 'first': layout['first']}


def write_top_vectors(args, ports, packets, expected, counters, disabled, groups, writes, out,
                      sequences=()):
    os.makedirs(out, exist_ok=True)

    def write(name, words):
        with open(os.path.join(out, name), 'w') as handle:
            handle.write(f'{len(words):x}\n')
            handle.writelines(f'{word:016x}\n' for word in words)

    stim = []
    for packet in packets:
        tuser = (packet['dest'] & 0x3F) | (packet['cls'] << 6) | (packet['mcast'] << 8)
        stim.append(packet['length'] | (tuser << 16) | (packet['port'] << 32)
                    | (packet['idle'] << 40) | (packet['error_beat'] << 48))
    write('stim.hex', stim)

    marking = args.marking
    expect = []
    first_cells = []
    for out_port, cls, source, mcast, n, size, error, maybe, cut in sorted(
            expected, key=lambda e: (e[0], (e[3] << 8) | (e[1] << 6) | e[2], e[4])):
        tid = source | (cls << 6) | (mcast << 8)
        expect.append(size | (error << 16) | (maybe << 17) | (cut << 18)
                      | (marking['expect'][cls] << 19) | (out_port << 24)
                      | (tid << 32) | (n << 48))
        first_cells.append((source << 32) | marking['first'][(source, n)])
    write('expect.hex', expect)
    write('mark_cells.hex', first_cells)
    write('mark_counters.hex', [low | (high << 32) for row in marking['counters']
                                for low, high in row])

    words = []
    for p in range(ports):
        words.extend(counters[p])
    write('counters.hex', words)

    # Register writes the top-level test applies before traffic
    regs = []
    mask = ((1 << ports) - 1) & ~sum(1 << j for j in disabled)
    if disabled:
        regs.append(ADDR_OUTPUT_ENABLE_LO | ((mask & MASK32) << 32))
        if ports > 32:
            regs.append(ADDR_OUTPUT_ENABLE_HI | ((mask >> 32) << 32))
    for group in sorted(groups):
        for half in range(2):
            value = (groups[group] >> (32 * half)) & MASK32
            if value:
                regs.append((ADDR_GROUP + 8 * group + 4 * half) | (value << 32))
    regs.extend(address | (data << 32) for address, data in args.pfc['regs'])
    regs.extend(address | (data << 32) for address, data in marking['regs'])
    write('regs.hex', regs)

    # Writes at a cycle counted from the start of traffic
    write('events.hex', [address | (cycle << 16) | (data << 32)
                         for cycle, address, data in sorted(writes)])

    # Port disables: cycle from the start of traffic, port, kind, enable delay
    write('disables.hex', [cycle | (port << 32) | (kind << 40) | (after << 48)
                           for cycle, kind, port, after in sequences])

    write_pfc_vectors(args.pfc, ports, write)

    offered = sum(p['length'] for p in packets)
    with open(os.path.join(out, 'top_summary.txt'), 'w') as handle:
        handle.write(f'packets                  {len(packets)}\n')
        handle.write(f'multicast                {sum(p["mcast"] for p in packets)}\n')
        handle.write(f'delivered                {len(expected)}\n')
        handle.write(f'offered_bytes            {offered}\n')
        handle.write(f'rx_drops                 {sum(c[1] & MASK32 for c in counters)}\n')
        handle.write(f'tx_errors                {sum(c[3] & MASK32 for c in counters)}\n')

# =============================================================================
# Priority flow control at the top level
# =============================================================================
#
# Every top-level vector set also holds pause.hex and pfc.hex, each a count
# line and then one 64-bit word per line, like the other files of a set.
#
# pause.hex   one change of the pause levels of one output, in cycle order
#             [31:0]   cycle from the start of traffic from which the level holds
#             [39:32]  output o
#             [43:40]  level of pfc_pause[o][3:0]
#
# pfc.hex     word 0   PAUSE_ENABLE written before traffic, bit o
#             word 1   [7:0] class limit L as the register holds it, [15:8] K,
#                      [23:16] R, [47:32] pause bound in cycles from the
#                      sample of the pause, [55:48] null cells per rise of B
#             word 2   XOFF thresholds, class c in [16c+10:16c]
#             word 3   XON thresholds, same layout
#             word 4   [15:0] WATCHDOG_SLOTS
#             word 5   inputs whose source honours XOFF, bit p
#             word 6+p output p: [31:0] most null cells of blocked classes
#                      (0xFFFFFFFF where a class can reach the class limit),
#                      [35:32] classes whose watchdog must fire, [39:36]
#                      classes whose watchdog may fire
#             word 6+N+2p      TX_PAUSED_SLOTS of port p, [31:0] least, [63:32] most
#             word 6+N+2p+1    RX_XOFF_SLOTS of port p, same layout
#
# The writes of PAUSE_ENABLE, CLASS_LIMIT, WATCHDOG_SLOTS and the thresholds
# that differ from reset are appended to regs.hex, and counters.hex carries the
# null-cell range above.


def pause_intervals(args, ports):
    """Merged pause intervals in slots from the start of traffic, per (output, class)."""
    raw = {}
    for item in args.pause or []:
        parts = item.split(':')
        if len(parts) != 4:
            raise SystemExit(f'--pause {item} is malformed')
        out, cls, start, end = (int(x, 0) for x in parts)
        if not (0 <= out < ports and 0 <= cls < NUM_CLASSES and 0 <= start < end <= args.slots):
            raise SystemExit(f'--pause {item} is out of range')
        raw.setdefault((out, cls), []).append((start, end))
    if args.pause_random > 0:
        rng = np.random.default_rng(args.seed + 0x9A05E)
        outputs = port_bits(parse_int(args.pause_outputs), ports) if args.pause_outputs \
            else np.ones(ports, bool)
        classes = port_bits(parse_int(args.pause_classes), NUM_CLASSES)
        for out in range(ports):
            for cls in range(NUM_CLASSES):
                if not (outputs[out] and classes[cls]):
                    continue
                slot = 0
                while True:
                    slot += int(rng.geometric(args.pause_random))
                    length = int(rng.integers(1, args.pause_max + 1))
                    if slot + length > args.slots:
                        break
                    raw.setdefault((out, cls), []).append((slot, slot + length))
                    slot += length
    merged = {}
    for key, items in raw.items():
        items.sort()
        joined = [list(items[0])]
        for start, end in items[1:]:
            if start <= joined[-1][1]:
                joined[-1][1] = max(joined[-1][1], end)
            else:
                joined.append([start, end])
        merged[key] = [tuple(item) for item in joined]
    return merged


def stored_limit(value):
    """CLASS_LIMIT as the register stores a write."""
    return min(max(value & 0x7F, 1), CLASS_LIMIT_MAX)


def class_value(items, reset, name):
    values = [reset] * NUM_CLASSES
    for item in items or []:
        cls, value = (int(x, 0) for x in item.split(':'))
        if not (0 <= cls < NUM_CLASSES and 0 <= value < 1 << 11):
            raise SystemExit(f'--{name} {item} is out of range')
        values[cls] = value
    return values


def pfc_expectations(args, ports, packets, outcomes, writes, cut_inputs, cut_outputs):
    intervals = pause_intervals(args, ports)
    if args.pause_enable:
        enable = parse_int(args.pause_enable) & ((1 << ports) - 1)
    else:
        enable = 0
        for out, _ in intervals:
            enable |= 1 << out
    limit = CLASS_LIMIT_RESET if args.class_limit is None else stored_limit(args.class_limit)
    xoff_reset, xon_reset = threshold_resets(CELLS_PER_INPUT[ports])
    xoff = class_value(args.xoff_threshold, xoff_reset, 'xoff-threshold')
    xon = class_value(args.xon_threshold, xon_reset, 'xon-threshold')
    honour = parse_int(args.honour_xoff) & ((1 << ports) - 1) if args.honour_xoff else 0
    enable_written = any(address in (ADDR_PAUSE_ENABLE_LO, ADDR_PAUSE_ENABLE_HI)
                         for _, address, _ in writes)
    regs = []
    for address, value in ((ADDR_PAUSE_ENABLE_LO, enable & MASK32),
                           (ADDR_PAUSE_ENABLE_HI, enable >> 32)):
        if value:
            regs.append((address, value))
    if args.class_limit is not None:
        regs.append((ADDR_CLASS_LIMIT, args.class_limit))
    if args.watchdog:
        regs.append((ADDR_WATCHDOG_SLOTS, args.watchdog))
    for cls in range(NUM_CLASSES):
        if xoff[cls] != xoff_reset:
            regs.append((ADDR_XOFF_THRESHOLD + 8 * cls, xoff[cls]))
        if xon[cls] != xon_reset:
            regs.append((ADDR_XON_THRESHOLD + 8 * cls, xon[cls]))

    # Cells of each class per input and per output, at most
    cells_in = np.zeros((ports, NUM_CLASSES), np.int64)
    cells_out = np.zeros((ports, NUM_CLASSES), np.int64)
    for packet, (fate, _, size, _, outputs) in zip(packets, outcomes):
        if fate != 'pass':
            continue
        cells = -(-size // PAYLOAD_BYTES) + 1
        cells_in[packet['port'], packet['cls']] += cells
        for out in set().union(*outputs):
            cells_out[out, packet['cls']] += cells

    # Null cells: two per rise of an enabled pause, unbounded where the class
    # limit or a flush can also make them
    nulls = []
    watchdog = []
    paused_slots = []
    for out in range(ports):
        on = (enable >> out) & 1 or enable_written
        rises = sum(len(intervals.get((out, cls), [])) for cls in range(NUM_CLASSES)) if on else 0
        unbounded = (cells_out[out] >= limit).any() or cut_inputs or out in cut_outputs
        nulls.append(MASK32 if unbounded else NULLS_PER_RISE * rises)
        must = may = 0
        for cls in range(NUM_CLASSES):
            lengths = [end - start for start, end in intervals.get((out, cls), [])] if on else []
            if args.watchdog and any(d >= args.watchdog + 2 for d in lengths) \
                    and (enable >> out) & 1 and not enable_written:
                must |= 1 << cls
            if args.watchdog and any(d >= args.watchdog - 1 for d in lengths):
                may |= 1 << cls
        watchdog.append((must, may))
        union = []
        for start, end in sorted(item for cls in range(NUM_CLASSES)
                                 for item in intervals.get((out, cls), [])):
            if union and start <= union[-1][1]:
                union[-1][1] = max(union[-1][1], end)
            else:
                union.append([start, end])
        least = sum(max(0, end - start - 2) for start, end in union)
        most = sum(end - start + 2 for start, end in union)
        if enable_written:
            least = 0
        elif not (enable >> out) & 1:
            least = most = 0
        paused_slots.append((least, most))
    xoff_slots = [(0, MASK32 if any(cells_in[p, c] >= xoff[c] for c in range(NUM_CLASSES))
                   else 0) for p in range(ports)]

    return {'intervals': intervals, 'enable': enable, 'limit': limit,
            'xoff': xoff, 'xon': xon, 'watchdog_slots': args.watchdog, 'honour': honour,
            'regs': regs, 'nulls': nulls, 'watchdog': watchdog, 'paused_slots': paused_slots,
            'xoff_slots': xoff_slots}


def write_pfc_vectors(pfc, ports, write):
    pauses = []
    for out in range(ports):
        edges = {}
        for cls in range(NUM_CLASSES):
            for start, end in pfc['intervals'].get((out, cls), []):
                edges.setdefault(start, []).append((cls, 1))
                edges.setdefault(end, []).append((cls, 0))
        level = 0
        for slot in sorted(edges):
            new = level
            for cls, high in edges[slot]:
                new = (new | (1 << cls)) if high else (new & ~(1 << cls))
            if new != level:
                pauses.append((slot * SLOT_CYCLES, out, new))
                level = new
    write('pause.hex', [cycle | (out << 32) | (level << 40)
                        for cycle, out, level in sorted(pauses)])
    words = [pfc['enable'],
             pfc['limit'] | (PFC_K << 8) | (PFC_R << 16) | (PAUSE_BOUND_CYCLES << 32)
             | (NULLS_PER_RISE << 48),
             sum(value << (16 * c) for c, value in enumerate(pfc['xoff'])),
             sum(value << (16 * c) for c, value in enumerate(pfc['xon'])),
             pfc['watchdog_slots'],
             pfc['honour']]
    for p in range(ports):
        must, may = pfc['watchdog'][p]
        words.append(pfc['nulls'][p] | (must << 32) | (may << 36))
    for p in range(ports):
        for least, most in (pfc['paused_slots'][p], pfc['xoff_slots'][p]):
            words.append(least | (most << 32))
    write('pfc.hex', words)

# =============================================================================
# Command line
# =============================================================================

MARK_HELP = """\
congestion marking:
  The marking registers of --mark-enable, --mark-queue, --mark-class and
  --mark-seed hold from slot 0 in the scheduler modes, where the LFSRs start
  from the seed as after a SEED_LOAD; --event can change them as
  mark_enable, mark_seed, mark_queue_limitsC, mark_queue_slopeC,
  mark_class_limitsC and mark_class_slopeC (register words in hex). In the
  top mode they are written through regs.hex before traffic: limits and
  slopes, then MARK_SEED followed by CONTROL.SEED_LOAD, then MARK_ENABLE.
  MIN and MAX take 0 to 2047 and SLOPE 0 to 65535, in decimal or 0x hex.

  expect.hex [20:19]   mark of the packet on tuser[1]: 0 must be 0, 1 must
                       be 1, 2 either. 0 for a class not enabled, 1 where a
                       trigger of the class has MAX <= 1, 0 where neither
                       trigger can fire at a depth up to NUM_CELLS (MAX above
                       NUM_CELLS, and MIN above it or (NUM_CELLS - MIN) x S
                       at most 1), otherwise 2. A class whose
                       registers are written under traffic (--write) takes 2
                       unless every register state gives one outcome.
  mark_cells.hex       one word per line of expect.hex, in its order:
                       [63:32] input, [31:0] index of the cell that holds the
                       packet's first byte among the cells of that input, by
                       the packing rules without timeout closes
  mark_counters.hex    two words per port p: RX_MARKED_CELLS[p], then
                       TX_MARKED_PACKETS[p], each [31:0] least and [63:32]
                       most
"""


def build_parser():
    parser = argparse.ArgumentParser(description='Mariposite-IQS reference model',
                                     epilog=MARK_HELP,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument('--ports', type=int, default=16, choices=sorted(STAGE_LENGTHS))
    parser.add_argument('--traffic', default='uniform',
                        choices=['uniform', 'diagonal', 'incast', 'single', 'permutation',
                                 'hotspot', 'flows'])
    parser.add_argument('--load', type=float, default=0.9)
    parser.add_argument('--slots', type=int, default=4000)
    parser.add_argument('--seed', type=int, default=1)
    parser.add_argument('--out', default='vec')
    parser.add_argument('--mode', default='both', choices=['sched', 'top', 'both', 'quality'])
    parser.add_argument('--searchers', type=int, default=None)
    parser.add_argument('--greedy', type=int, default=None, choices=(0, 1),
                        help='greedy candidate, on by default when there are searchers')
    parser.add_argument('--lengths', default='uniform:64:9216')
    parser.add_argument('--classes', default='all')
    parser.add_argument('--hot', type=int, default=0)
    parser.add_argument('--cells', type=int, default=0)
    parser.add_argument('--stall-prob', type=float, default=0.0)
    parser.add_argument('--stall', action='append', metavar='OUT:START:END')
    parser.add_argument('--return-phase', type=int, default=None, choices=range(SLOT_CYCLES))
    parser.add_argument('--event', action='append', metavar='SLOT:PHASE:KEY=HEX')
    parser.add_argument('--format-error-rate', type=float, default=0.0)
    parser.add_argument('--dest-error-rate', type=float, default=0.0)
    parser.add_argument('--mcast-rate', type=float, default=0.0)
    parser.add_argument('--mcast-cells', type=int, default=1)
    parser.add_argument('--mcast-inputs', default='')
    parser.add_argument('--groups', default='', metavar='G=HEX,...')
    parser.add_argument('--disable-output', default='')
    parser.add_argument('--inputs', default='')
    parser.add_argument('--mcast-groups', default='')
    parser.add_argument('--mcast-start', type=int, default=0, metavar='CYCLES')
    parser.add_argument('--group', action='append', metavar='G:MASK')
    parser.add_argument('--write', action='append', metavar='CYCLE:ADDR:DATA')
    parser.add_argument('--held-output', default='')
    parser.add_argument('--disable', action='append', metavar='KIND:PORT:CYCLE:AFTER')
    parser.add_argument('--flow', action='append', metavar='INPUT:OUTPUT')
    parser.add_argument('--cell-flow', action='append', metavar='IN:OUT:CLASS:LOAD[:START:END]')
    parser.add_argument('--block', action='append', metavar='OUT:CLASS:START:END')
    parser.add_argument('--block-toggle', type=float, default=0.0, metavar='RATE')
    parser.add_argument('--block-outputs', default='', metavar='HEX')
    parser.add_argument('--block-classes', default='f', metavar='HEX')
    parser.add_argument('--class-dest', action='append', metavar='CLASS:OUTPUT')
    parser.add_argument('--pause', action='append', metavar='OUT:CLASS:START:END')
    parser.add_argument('--pause-random', type=float, default=0.0, metavar='RATE')
    parser.add_argument('--pause-max', type=int, default=400, metavar='SLOTS')
    parser.add_argument('--pause-outputs', default='', metavar='HEX')
    parser.add_argument('--pause-classes', default='f', metavar='HEX')
    parser.add_argument('--pause-enable', default='', metavar='HEX')
    parser.add_argument('--class-limit', type=int, default=None)
    parser.add_argument('--xoff-threshold', action='append', metavar='CLASS:CELLS')
    parser.add_argument('--xon-threshold', action='append', metavar='CLASS:CELLS')
    parser.add_argument('--watchdog', type=int, default=0, metavar='SLOTS')
    parser.add_argument('--honour-xoff', default='', metavar='HEX')
    parser.add_argument('--mark-enable', default='', metavar='HEX',
                        help='MARK_ENABLE, bit c enables marking of class c')
    parser.add_argument('--mark-queue', action='append', metavar='C:MIN:MAX:SLOPE',
                        help='MARK_QUEUE_LIMITS[c] and MARK_QUEUE_SLOPE[c]')
    parser.add_argument('--mark-class', action='append', metavar='C:MIN:MAX:SLOPE',
                        help='MARK_CLASS_LIMITS[c] and MARK_CLASS_SLOPE[c]')
    parser.add_argument('--mark-seed', default='', metavar='HEX',
                        help='MARK_SEED, loaded into the marking LFSRs before traffic')
    return parser


def main(argv=None):
    args = build_parser().parse_args(argv)
    ports = args.ports
    if args.searchers is not None and not 0 <= args.searchers <= 8:
        raise SystemExit('--searchers takes 0 to 8')
    if args.mode == 'quality':
        # The harness drains every egress at once and returns credits in phase 2
        args.stall_prob = 0.0
        args.stall = None
        args.return_phase = 2
        args.cells = args.cells or (512 if ports <= 16 else 1024)
        stats = run_quality(args, ports, args.out)
        print('quality: ' + ' '.join(f'{k}={stats[k]}' for k in sorted(stats)))
        return 0
    if args.mode in ('sched', 'both'):
        run = run_scheduler(args, ports, args.slots, np.random.default_rng(args.seed))
        folder = os.path.join(args.out, 'sched') if args.mode == 'both' else args.out
        stats = write_sched_vectors(run, folder)
        print('sched: ' + ' '.join(f'{k}={stats[k]}' for k in sorted(stats)))
    if args.mode in ('top', 'both'):
        if args.traffic == 'single':
            raise SystemExit('single traffic has no top-level form')
        folder = os.path.join(args.out, 'top') if args.mode == 'both' else args.out
        packets, expected, counters, disabled, groups, writes, sequences = run_top(
            args, ports, np.random.default_rng(args.seed + 0x5EED))
        write_top_vectors(args, ports, packets, expected, counters, disabled, groups, writes,
                          folder, sequences)
        print(f'top: packets={len(packets)} delivered={len(expected)}')
    return 0


if __name__ == '__main__':
    sys.exit(main())
