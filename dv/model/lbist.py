import json
import os
import random
import re
from collections import deque

import numpy as np

from . import occ_capture

# BUILD AND SPECIFICATION CONSTANTS
POLY_LOW = 0x1B  # x^64 + x^4 + x^3 + x + 1
MASK64 = (1 << 64) - 1
WORD_BITS = 256
WORD_MASK = (1 << WORD_BITS) - 1
MEMORY_WORDS = 256
LIMIT = 4096
SINCE_MAX = 8
WEIGHT_WORDS = 6
MASK_WORDS = 2
CELL_WORDS = 1
CELLS = 8
CELL_BITS = 23
DRAIN = 4  # last flush decision to compare

HDR_GOLDEN = 64
HDR_COUNT = 128
HDR_NEW_WEIGHTS = 152
HDR_NEW_MASK = 153
HDR_NEW_CELLS = 154
HDR_LAST = 155

ERR_PROGRAM = 0
ERR_TIMEOUT = 1
ERR_CLOCK = 2
ERR_ABORTED = 3
ERR_NAMES = {ERR_PROGRAM: "program", ERR_TIMEOUT: "timeout", ERR_CLOCK: "clock", ERR_ABORTED: "aborted"}

OCC_ANSWER = 0
OCC_SILENT = 1
OCC_STUCK_HIGH = 2

FAULT_CODES = {"x_chain": 1, "stuck0": 2, "stuck1": 3, "x_cell": 5, "flip_cell": 6}
CELL_FAULTS = ("x_cell", "flip_cell")

TABLE_FILE = os.path.join(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))),
                          "rtl", "include", "gd_lb_tables.vh")


class ModelError(Exception):
    """A case the model refuses, or one whose outcome it cannot predict."""


def chains_of(m):
    return (1 << m) - 1


def legal_n(m):
    return (1, 15) if m == 4 else (32, chains_of(m))


# TABLES
def _table_fields(text, name):
    body = re.search(r"localparam\s*\[(\d+):0\]\s*" + name + r"\s*=\s*\{(.*?)\};", text, re.S)
    if not body:
        raise ModelError(f"{name} not found in the table file")
    width = int(body.group(1)) + 1
    value = 0
    total = 0
    for size, digits in re.findall(r"(\d+)'h([0-9a-fA-F_]+)", body.group(2)):
        value = (value << int(size)) | int(digits.replace("_", ""), 16)
        total += int(size)
    if total != width:
        raise ModelError(f"{name} has {total} bits, declared {width}")
    return value


class Tables:
    def __init__(self, path=TABLE_FILE):
        with open(path) as handle:
            text = handle.read()
        taps = _table_fields(text, "LB_PS_TAPS")
        columns = _table_fields(text, "LB_COL_TAPS")
        self.chains = 511

        # taps[j][i] lists the three PRPG stages of output i of chain j
        self.taps = [[[(taps >> (72 * j + 18 * i + 6 * t)) & 63 for t in range(3)] for i in range(4)]
                     for j in range(self.chains)]
        self.column_bits = [[(columns >> (18 * j + 6 * t)) & 63 for t in range(3)] for j in range(self.chains)]

    def output_mask(self, chain, output):
        mask = 0
        for stage in self.taps[chain][output]:
            mask ^= 1 << stage
        return mask

    def column(self, chain):
        value = 0
        for bit in self.column_bits[chain]:
            value ^= 1 << bit
        return value


_TABLES = None


def tables():
    global _TABLES
    if _TABLES is None:
        _TABLES = Tables()
    return _TABLES


# LFSR STEP
def lfsr_step(value):
    top = value >> 63
    return ((value << 1) & MASK64) ^ (POLY_LOW if top else 0)


def misr_step(signature, word):
    return lfsr_step(signature) ^ word


def parity(value):
    return value.bit_count() & 1


# PHASE SHIFTER AND WEIGHTS
class PhaseShifter:
    """Bit-sliced: every output is a row with one bit per chain."""

    def __init__(self, table, chains):
        self.chains = chains

        # slices[i][b]: chains whose output i reads PRPG stage b
        self.slices = [[0] * 64 for _ in range(4)]
        for j in range(chains):
            for i in range(4):
                mask = table.output_mask(j, i)
                for b in range(64):
                    if (mask >> b) & 1:
                        self.slices[i][b] |= 1 << j

    def outputs(self, state):
        rows = [0, 0, 0, 0]
        b = 0
        while state:
            if state & 1:
                for i in range(4):
                    rows[i] ^= self.slices[i][b]
            state >>= 1
            b += 1
        return rows


def weighted(code, p):
    p0, p1, p2, p3 = p
    if code in (0, 7):
        return p0
    if code == 1:
        return p0 & p1
    if code == 2:
        return p0 | p1
    if code == 3:
        return p0 & p1 & p2
    if code == 4:
        return p0 | p1 | p2
    if code == 5:
        return p0 & p1 & p2 & p3
    return p0 | p1 | p2 | p3


class Settings:
    """Weights, mask and cells held by the controller from phase to phase."""

    def __init__(self, chains):
        self.chains = chains
        self.codes = [0] * chains
        self.mask = 0
        self.cells = []

    def copy(self):
        other = Settings(self.chains)
        other.codes = list(self.codes)
        other.mask = self.mask
        other.cells = list(self.cells)
        return other

    def code_groups(self):
        groups = [0] * 8
        for j, code in enumerate(self.codes):
            groups[code] |= 1 << j
        return groups


def chain_inputs(shifter, groups, state, active):
    p = shifter.outputs(state)
    row = 0
    for code in range(8):
        if groups[code]:
            row |= groups[code] & weighted(code, p)
    return row & active


# CIRCUIT UNDER TEST
class Faults:
    def __init__(self, items=()):
        self.x_chains = 0
        self.stuck0 = 0
        self.stuck1 = 0
        self.x_cells = {}  # unload cycle -> chains
        self.flip_cells = {}  # unload cycle -> chains
        for item in items:
            kind = item["kind"]
            bit = 1 << item["chain"]
            if kind == "x_chain":
                self.x_chains |= bit
            elif kind == "stuck0":
                self.stuck0 |= bit
            elif kind == "stuck1":
                self.stuck1 |= bit
            elif kind == "x_cell":
                cycle = item["cycle"]
                self.x_cells[cycle] = self.x_cells.get(cycle, 0) | bit
            elif kind == "flip_cell":
                cycle = item["cycle"]
                self.flip_cells[cycle] = self.flip_cells.get(cycle, 0) | bit
            else:
                raise ModelError(f"unknown fault kind {kind}")


class Chains:
    """Row k holds, for every chain, the bit that leaves at unload cycle k."""

    def __init__(self, chains, n, length, faults=None, capture=None):
        self.all = (1 << chains) - 1
        self.active = (1 << n) - 1
        self.n = n
        self.length = length
        self.faults = faults or Faults()
        self.rows = deque([0] * length)
        self.since_capture = None
        self.response = [0] * 7
        for r in range(7):
            for j in range(n):
                if (5 * j + 3 * r) % 7 == 0:
                    self.response[r] |= 1 << j

        # Optional occ_capture.Capture, with the cells it leaves unknown
        self.capture_with = capture
        self.unknown_rows = deque([0] * length)
        self.capture_x = 0  # unknown capture cells at the tail of the last shift
        self.pulses = []

    def rotate(self, row, amount):
        # bit j takes bit (j + amount) mod n
        amount %= self.n
        if amount == 0:
            return row
        return ((row >> amount) | (row << (self.n - amount))) & self.active

    def capture(self):
        if self.capture_with is not None:
            rows, unknown, pulses = self.capture_with.apply(list(self.rows), list(self.unknown_rows), self.n,
                                                            self.length)
            self.rows = deque(rows)
            self.unknown_rows = deque(unknown)
            self.pulses.append(pulses)
            self.since_capture = 0
            return
        captured = deque()
        for k, row in enumerate(self.rows):
            row &= self.active
            captured.append(row ^ self.rotate(row, 1) ^ self.rotate(row, 3) ^ self.response[k % 7])
        self.rows = captured
        self.since_capture = 0

    def shift(self, scan_in):
        """Returns the tail values and the chains whose tail is unknown."""
        tail = self.rows.popleft()
        self.rows.append(scan_in)
        if self.capture_with is not None:
            self.capture_x = self.unknown_rows.popleft()
            self.unknown_rows.append(0)
        unknown = self.faults.x_chains | (self.all & ~self.active)
        if self.since_capture is not None:
            unknown |= self.faults.x_cells.get(self.since_capture, 0)
            tail ^= self.faults.flip_cells.get(self.since_capture, 0)
            self.since_capture += 1
        tail = (tail & ~self.faults.stuck0) | self.faults.stuck1
        unknown &= ~(self.faults.stuck0 | self.faults.stuck1)
        return tail & ~unknown & self.all, unknown


# MASK AND COMPACTOR
class Compactor:
    def __init__(self, table, chains):
        # feeds[b]: chains whose column has bit b
        self.feeds = [0] * 64
        for j in range(chains):
            column = table.column(j)
            for b in range(64):
                if (column >> b) & 1:
                    self.feeds[b] |= 1 << j

    def word(self, row):
        value = 0
        for b in range(64):
            if (row & self.feeds[b]).bit_count() & 1:
                value |= 1 << b
        return value


def masked_chains(settings, n, length, unload_cycle, all_chains):
    masked = (all_chains & ~((1 << n) - 1)) | settings.mask
    for chain, cycle in settings.cells:
        if cycle == unload_cycle and chain < n and cycle < length:
            masked |= 1 << chain
    return masked


# DATA PATH OF ONE PHASE
class PhaseData:
    """PRPG, chains, mask, compactor and MISR of the phase being run."""

    def __init__(self, build, n, length, settings, seed, chains):
        self.build = build
        self.n = n
        self.length = length
        self.settings = settings
        self.groups = settings.code_groups()
        self.state = seed
        self.chains = chains
        self.all = (1 << build.chains) - 1
        self.signature = 0
        self.unknown = False
        self.unload_cycle = 0

    def scan_in(self):
        return chain_inputs(self.build.shifter, self.groups, self.state, (1 << self.n) - 1)

    def shift(self, load, unload):
        """One shift, returns the chain inputs driven."""
        row = self.scan_in() if load else 0
        tail, unknown = self.chains.shift(row)
        if load:
            self.state = lfsr_step(self.state)
        # The word enters the MISR at once. Its three-clock delay only matters to the compare,
        # which comes after the last word.
        if unload:
            masked = masked_chains(self.settings, self.n, self.length, self.unload_cycle, self.all)
            if unknown & ~masked:
                self.unknown = True
            if self.chains.capture_x & ~masked:
                raise ModelError(f"unload cycle {self.unload_cycle}: chains 0x{self.chains.capture_x & ~masked:x} "
                                 "are unknown after the capture and not masked")
            self.signature = misr_step(self.signature, self.build.compactor.word(tail & ~masked))
            self.unload_cycle = (self.unload_cycle + 1) % self.length
        return row


class Build:
    def __init__(self, m, table=None):
        table = table or tables()
        self.m = m
        self.chains = chains_of(m)
        self.shifter = PhaseShifter(table, self.chains)
        self.compactor = Compactor(table, self.chains)


_BUILDS = {}


def build_of(m):
    if m not in _BUILDS:
        _BUILDS[m] = Build(m)
    return _BUILDS[m]


def phase_signature(build, n, length, settings, seed, patterns, faults=None, fast=None, capture=None):
    """Signature of one phase without a clock, or None if an X reaches the MISR."""
    if fast is None:
        fast = length == 1 and faults is None and patterns > LONG_PATTERNS and capture is None
    if fast:
        return long_phase_signature(build, n, settings, seed, patterns)
    data = PhaseData(build, n, length, settings, seed, Chains(build.chains, n, length, faults, capture))
    for _ in range(length):
        data.shift(load=True, unload=False)
    data.chains.capture()
    for _ in range(1, patterns):
        for _ in range(length):
            data.shift(load=True, unload=True)
        data.chains.capture()
    for _ in range(length):
        data.shift(load=False, unload=True)
    return None if data.unknown else data.signature


# LONG PHASES
# At L = 1 pattern p loads the PRPG value seed * x^p, and the next shift unloads it after one
# capture, so a phase is computed on arrays of PRPG values instead of shift by shift.
LONG_PATTERNS = 4096  # above this, phase_signature takes the array path at L = 1
LONG_BLOCK = 4096
LONG_CHUNK = 1 << 20


def prpg_values(seed, count):
    """seed * x^k for k from 0 to count - 1, as a uint64 array."""
    jump = [times_x_power(1 << b, LONG_BLOCK) for b in range(64)]
    rows = -(-count // LONG_BLOCK)
    starts = np.zeros(rows, dtype=np.uint64)
    state = seed
    for r in range(rows):
        starts[r] = state
        state = apply_images(jump, state)

    table = np.empty((LONG_BLOCK, rows), dtype=np.uint64)
    table[0] = starts
    for i in range(1, LONG_BLOCK):
        previous = table[i - 1]
        table[i] = (previous << np.uint64(1)) ^ ((previous >> np.uint64(63)) * np.uint64(POLY_LOW))
    return table.T.reshape(-1)[:count]


def long_phase_signature(build, n, settings, seed, patterns):
    """Signature of a phase at L = 1 without faults, computed on arrays."""
    table = tables()
    masked = masked_chains(settings, n, 1, 0, (1 << build.chains) - 1)
    response = [int((5 * j) % 7 == 0) for j in range(n)]
    columns = [np.uint64(table.column(j)) for j in range(n)]
    values = prpg_values(seed, patterns)

    signature = 0
    for first in range(0, patterns, LONG_CHUNK):
        states = values[first:first + LONG_CHUNK]
        loaded = []
        for j in range(n):
            outputs = tuple((np.bitwise_count(states & np.uint64(table.output_mask(j, i))) & 1).astype(np.uint8)
                            for i in range(4))
            loaded.append(weighted(settings.codes[j], outputs))

        # capture, mask and compactor
        words = np.zeros(len(states), dtype=np.uint64)
        for j in range(n):
            if (masked >> j) & 1:
                continue
            bit = loaded[j] ^ loaded[(j + 1) % n] ^ loaded[(j + 3) % n] ^ np.uint8(response[j])
            words ^= bit.astype(np.uint64) * columns[j]

        signature = times_x_power(signature, len(words)) ^ misr_sum(words)
    return signature


def times_x_power(value, power):
    """value * x^power modulo the polynomial."""
    images = [lfsr_step(1 << b) for b in range(64)]
    result = value
    while power:
        if power & 1:
            result = apply_images(images, result)
        images = [apply_images(images, image) for image in images]
        power >>= 1
    return result


def apply_images(images, value):
    result = 0
    for b in range(64):
        if (value >> b) & 1:
            result ^= images[b]
    return result


def misr_sum(words):
    """MISR of a zero signature after stepping in every word of the array in order."""
    size = 1
    while size < len(words):
        size *= 2
    level = np.zeros(size, dtype=np.uint64)
    level[size - len(words):] = words  # leading zeros add nothing

    # Pairs are joined as x^span * earlier + later, the span doubling at every level.
    span = 1
    images = None
    while len(level) > 1:
        earlier, later = level[0::2], level[1::2]
        if span <= 32:
            high = earlier >> np.uint64(64 - span)
            folded = high ^ (high << np.uint64(1)) ^ (high << np.uint64(3)) ^ (high << np.uint64(4))
            moved = (earlier << np.uint64(span)) ^ folded
        else:
            if images is None:
                images = [times_x_power(1 << b, span) for b in range(64)]
            moved = np.zeros(len(earlier), dtype=np.uint64)
            for b in range(64):
                moved ^= ((earlier >> np.uint64(b)) & np.uint64(1)) * np.uint64(images[b])
            images = [apply_images(images, image) for image in images]
        level = moved ^ later
        span *= 2
    return int(level[0]) if len(level) else 0


# PROGRAM WORDS
def header_word(seed, golden, patterns, new_weights, new_mask, new_cells, last):
    word = seed & MASK64
    word |= (golden & MASK64) << HDR_GOLDEN
    word |= (patterns - 1) << HDR_COUNT
    word |= int(new_weights) << HDR_NEW_WEIGHTS
    word |= int(new_mask) << HDR_NEW_MASK
    word |= int(new_cells) << HDR_NEW_CELLS
    word |= int(last) << HDR_LAST
    return word


def split_words(vector, count):
    return [(vector >> (WORD_BITS * i)) & WORD_MASK for i in range(count)]


def weight_words(codes):
    vector = 0
    for j, code in enumerate(codes):
        vector |= code << (3 * j)
    return split_words(vector, WEIGHT_WORDS)


def mask_words(mask):
    return split_words(mask, MASK_WORDS)


def cell_word(cells):
    word = 0
    for e, (chain, cycle) in enumerate(cells):
        entry = (1 << 22) | (chain << 13) | cycle
        word |= entry << (CELL_BITS * e)
    return word


def record_words(seed, golden, patterns, codes=None, mask=None, cells=None, last=False):
    words = [header_word(seed, golden, patterns, codes is not None, mask is not None, cells is not None, last)]
    if codes is not None:
        words += weight_words(codes)
    if mask is not None:
        words += mask_words(mask)
    if cells is not None:
        words.append(cell_word(cells))
    return words


def decode_header(word):
    return {
        "seed": word & MASK64,
        "golden": (word >> HDR_GOLDEN) & MASK64,
        "patterns": ((word >> HDR_COUNT) & 0xFFFFFF) + 1,
        "new_weights": (word >> HDR_NEW_WEIGHTS) & 1,
        "new_mask": (word >> HDR_NEW_MASK) & 1,
        "new_cells": (word >> HDR_NEW_CELLS) & 1,
        "last": (word >> HDR_LAST) & 1,
    }


def apply_words(settings, header, words):
    """Settings after the optional words of one record, in record order."""
    settings = settings.copy()
    position = 0
    if header["new_weights"]:
        vector = 0
        for i in range(WEIGHT_WORDS):
            vector |= words[position + i] << (WORD_BITS * i)
        position += WEIGHT_WORDS
        settings.codes = [(vector >> (3 * j)) & 7 for j in range(settings.chains)]
    if header["new_mask"]:
        vector = 0
        for i in range(MASK_WORDS):
            vector |= words[position + i] << (WORD_BITS * i)
        position += MASK_WORDS
        settings.mask = vector & ((1 << settings.chains) - 1)
    if header["new_cells"]:
        word = words[position]
        settings.cells = []
        for e in range(CELLS):
            entry = (word >> (CELL_BITS * e)) & ((1 << CELL_BITS) - 1)
            if entry >> 22:
                settings.cells.append(((entry >> 13) & 0x1FF, entry & 0x1FFF))
    return settings


def optional_words(header):
    return WEIGHT_WORDS * header["new_weights"] + MASK_WORDS * header["new_mask"] + CELL_WORDS * header["new_cells"]


# CLOCK CONTROLLER AND HANDSHAKE
class Handshake:
    """The controller's request and synchronizer with the testbench's clock-controller model.

    Attributes hold the values of the current cycle, and advance() moves to the next one.
    """

    def __init__(self, mode, latency, on_capture=None):
        self.mode = mode
        self.latency = latency
        self.on_capture = on_capture
        high = 1 if mode == OCC_STUCK_HIGH else 0
        self.ack = high
        self.ack_past = [high, high]  # one and two cycles ago
        self.req = 0
        self.release = 0
        self.countdown = None  # cycles until the clock controller raises ack
        self.begin = False

    def ack_sync(self):
        return self.ack_past[1]

    def busy(self):
        return bool(self.req or self.release or self.ack_sync())

    def completes(self):
        return bool(self.release and not self.ack_sync())

    def advance(self):
        req, release, ack = self.req, self.release, self.ack
        sync = self.ack_sync()

        # controller side
        next_req, next_release = req, release
        if self.begin:
            next_req = 1
        if req and sync:
            next_req = 0
            next_release = 1
        if release and not sync:
            next_release = 0
        self.begin = False

        # clock controller
        next_ack = ack
        if self.mode == OCC_ANSWER:
            if self.countdown is not None:
                self.countdown -= 1
                if self.countdown == 0:
                    self.countdown = None
                    next_ack = 1
            elif not ack and req:
                if self.latency == 0:
                    next_ack = 1
                else:
                    self.countdown = self.latency
            if ack and not req:
                next_ack = 0

        self.ack_past = [ack, self.ack_past[0]]
        self.req, self.release, self.ack = next_req, next_release, next_ack
        if next_ack and not ack and self.on_capture:
            self.on_capture()


# SEQUENCER
WAIT, FETCH, SHIFT, CAPTURE, FLUSH, COMPARE = "wait", "fetch", "shift", "capture", "flush", "compare"

# STATUS state codes
ST_IDLE, ST_WAIT, ST_FETCH, ST_SHIFT, ST_CAPTURE, ST_FLUSH, ST_COMPARE, ST_STOP = range(8)


class RunEnd(Exception):
    pass


class Config:
    def __init__(self, m=9, n=None, length=1, cadence=1, window=64, start_address=0, stop_on_fail=False,
                 occ_mode=OCC_ANSWER, latency=0, abort_cycle=0, reset_cycle=None):
        self.m = m
        self.n = chains_of(m) if n is None else n
        self.length = length
        self.cadence = cadence
        self.window = window
        self.start_address = start_address
        self.stop_on_fail = stop_on_fail
        self.occ_mode = occ_mode
        self.latency = latency
        self.abort_cycle = abort_cycle
        self.reset_cycle = reset_cycle  # first cycle of a controller reset, None for none

    def check(self):
        low, high = legal_n(self.m)
        problems = []
        if self.m not in (4, 9):
            problems.append(f"m {self.m}")
        if not low <= self.n <= high:
            problems.append(f"n {self.n} outside {low} to {high}")
        if not 1 <= self.length <= 8192:
            problems.append(f"l {self.length}")
        if not 1 <= self.cadence <= 8:
            problems.append(f"cadence {self.cadence}")
        if not 16 <= self.window <= 1023:
            problems.append(f"window {self.window}")
        if not 0 <= self.start_address <= 255:
            problems.append(f"start address {self.start_address}")
        if self.occ_mode not in (0, 1, 2) or self.latency < 0:
            problems.append("clock controller")
        if self.abort_cycle and self.abort_cycle < 2:
            problems.append("abort_cycle must be 0 or at least 2, after the start transfer")
        if self.reset_cycle is not None and self.reset_cycle < 1:
            problems.append("reset_cycle must follow the start")
        if problems:
            raise ModelError(", ".join(problems))


class Result:
    def __init__(self):
        self.shifts = []  # (cycle of lb_shift_en, lb_scan_in)
        self.requests = []  # cycle in which lb_capture_req rises
        self.end = None
        self.end_state = None
        self.errors = set()
        self.phases_run = 0
        self.failing = 0
        self.first_fail = 0
        self.first_signature = 0
        self.last_signature = 0
        self.passed = False
        self.unknown_phases = []  # phases compared with an unmasked X
        self.signatures = []  # per compared phase, None when unknown
        self.pattern_starts = []  # first shift decision of every pattern
        self.fetches = []  # header read cycles
        self.captures = []  # (begin, complete) cycles
        self.compares = []
        self.cut = False  # ended by a controller reset, so nothing was written at the end
        self.events = []  # (cycle, registers) after every compare and the first timeout
        self.steps = []  # (first cycle, STATUS state) at every row of the status table

    def registers(self, done=None):
        flags = 0
        for bit in self.errors:
            flags |= 1 << bit
        done = not self.cut if done is None else done
        passed = self.passed and done
        result = 1 | (int(done) << 1) | (int(passed) << 2) | (flags << 4) | (self.phases_run << 16)
        fails = self.failing | (self.first_fail << 16)
        return {
            "RESULT": result,
            "FAILS": fails,
            "FIRST_SIG0": self.first_signature & 0xFFFFFFFF,
            "FIRST_SIG1": self.first_signature >> 32,
            "LAST_SIG0": self.last_signature & 0xFFFFFFFF,
            "LAST_SIG1": self.last_signature >> 32,
            "ERR": flags,
        }

    def record(self, cycle):
        self.events.append((cycle, self.registers(done=False)))

    def registers_at_reset(self, reset_cycle):
        """Registers after a controller reset whose first cycle is reset_cycle.

        A run that ended before it keeps its final values. Otherwise the values are those
        written up to the end of cycle reset_cycle - 1, with done and pass clear.
        """
        if reset_cycle - 1 >= self.end and not self.cut:
            return self.registers()
        values = Result().registers(done=False)
        for cycle, registers in self.events:
            if cycle < reset_cycle:
                values = registers
        return values


class Controller:
    """Cycle-by-cycle run of gd_lbist from the start accepted in cycle 0."""

    def __init__(self, config, memory, faults=None, build=None, capture=None):
        config.check()
        self.config = config
        self.memory = list(memory) + [0] * (MEMORY_WORDS - len(memory))
        self.build = build or build_of(config.m)
        self.faults = faults or Faults()
        self.chains = Chains(self.build.chains, config.n, config.length, self.faults, capture)
        self.handshake = Handshake(config.occ_mode, config.latency, self.chains.capture)
        self.abort_from = config.abort_cycle + 1 if config.abort_cycle else None
        self.result = Result()
        self.cycle = 1
        self.state = WAIT
        self.last_decision = -SINCE_MAX
        self.earliest = 0
        self.settings = Settings(self.build.chains)
        self.data = None
        self.header = None
        self.last_flag = 0

    # cycle helpers
    def advance(self):
        self.handshake.advance()
        self.cycle += 1
        if self.config.reset_cycle is not None and self.cycle >= self.config.reset_cycle:
            self.cut()

    def cut(self):
        """The controller reset ends the run at once, and no result is written."""
        result = self.result
        result.cut = True
        result.end = self.config.reset_cycle - 1
        result.end_state = self.state
        result.shifts = [shift for shift in result.shifts if shift[0] < self.config.reset_cycle]
        raise RunEnd()

    def aborting(self):
        return self.abort_from is not None and self.cycle >= self.abort_from

    def end(self, *errors):
        self.result.errors.update(errors)
        self.result.end = self.cycle
        self.result.end_state = self.state
        raise RunEnd()

    def check_cycle(self, *errors, ending=False):
        """Ends the run in this cycle for the given reasons, or for a pending abort."""
        errors = set(errors)
        if self.aborting():
            # A pending abort stops the read, so a zero seed or word 256 is not seen.
            errors.discard(ERR_PROGRAM)
            errors.add(ERR_ABORTED)
        if errors or ending:
            self.end(*errors)

    def read(self, address, *errors):
        errors = set(errors)
        if address >= MEMORY_WORDS:
            errors.add(ERR_PROGRAM)
        self.check_cycle(*errors)
        return self.memory[address]

    # run
    def run(self):
        try:
            if self.config.reset_cycle is not None and self.config.reset_cycle <= 1:
                self.cut()
            self.start_wait()
            address = self.config.start_address
            phase = 0
            while True:
                address = self.fetch(address)
                self.run_phase(phase)
                phase += 1
        except RunEnd:
            pass
        result = self.result
        result.passed = (not result.cut and result.end_state == COMPARE and self.last_flag
                         and result.failing == 0 and not result.errors)
        return result

    def start_wait(self):
        self.state = WAIT
        self.result.steps.append((1, ST_WAIT))
        while True:
            self.check_cycle(*([ERR_CLOCK] if self.cycle == 1 + LIMIT else []))
            if not self.handshake.busy():
                return
            self.advance()

    def fetch(self, address):
        self.state = FETCH
        first = self.cycle
        self.result.fetches.append(first)
        self.result.steps.append((first + 1, ST_FETCH))
        header = decode_header(self.read(address))
        self.advance()

        count = optional_words(header)
        words = []
        seen_zero = [ERR_PROGRAM] if header["seed"] == 0 else []
        if count == 0:
            self.check_cycle(*seen_zero)
        for i in range(1, count + 1):
            words.append(self.read(address + i, *(seen_zero if i == 1 else [])))
            self.advance()

        self.header = header
        self.last_flag = header["last"]
        self.settings = apply_words(self.settings, header, words)
        self.earliest = first + count + 2
        self.result.steps.append((self.earliest, ST_SHIFT))
        return address + 1 + count

    def wait_shift(self):
        while self.cycle < self.earliest or self.cycle - self.last_decision < self.config.cadence:
            self.check_cycle()
            self.advance()
        self.check_cycle()

    def shift(self, load, unload):
        self.wait_shift()
        row = self.data.shift(load, unload)
        self.result.shifts.append((self.cycle + 1, row))
        self.last_decision = self.cycle
        self.advance()

    def capture(self, point):
        window = self.config.window
        while self.cycle < point:
            self.check_cycle()
            self.advance()

        self.state = CAPTURE
        while True:
            self.check_cycle(*([ERR_CLOCK] if self.cycle == point + LIMIT else []))
            if not self.handshake.busy():
                break
            self.advance()
        begin = self.cycle
        self.handshake.begin = True
        self.result.requests.append(begin + 1)
        self.advance()

        # in progress: an abort waits for the handshake
        while True:
            if self.cycle == begin + window + 1 and ERR_TIMEOUT not in self.result.errors:
                self.result.errors.add(ERR_TIMEOUT)
                self.result.record(self.cycle)
            if self.cycle == point + LIMIT:
                self.check_cycle(ERR_CLOCK)
            if self.handshake.completes():
                self.check_cycle()
                break
            self.advance()
        complete = self.cycle
        self.result.captures.append((begin, complete))
        self.earliest = begin + window + 1 if complete <= begin + window else complete + 1
        self.advance()

    def run_phase(self, phase):
        config = self.config
        header = self.header
        length = config.length
        self.data = PhaseData(self.build, config.n, length, self.settings, header["seed"], self.chains)

        self.state = SHIFT
        for pattern in range(header["patterns"]):
            for k in range(length):
                self.wait_shift()
                if k == 0:
                    self.result.pattern_starts.append(self.cycle)
                self.shift(load=True, unload=pattern > 0)
            self.result.steps.append((self.last_decision + 1, ST_CAPTURE))
            self.capture(self.last_decision + config.cadence)
            final = pattern == header["patterns"] - 1
            self.result.steps.append((self.earliest, ST_FLUSH if final else ST_SHIFT))
            self.state = SHIFT

        self.state = FLUSH
        for k in range(length):
            self.shift(load=False, unload=True)
        self.result.steps.append((self.last_decision + 1, ST_COMPARE))

        self.state = COMPARE
        compare = self.last_decision + DRAIN
        while self.cycle < compare:
            self.check_cycle()
            self.advance()
        self.compare(phase)

    def compare(self, phase):
        result = self.result
        data = self.data
        signature = None if data.unknown else data.signature
        result.phases_run += 1
        result.compares.append(self.cycle)
        result.signatures.append(signature)
        if signature is None:
            result.unknown_phases.append(phase)

        # An unknown signature is counted as failing. It matches the golden one with chance 2^-64.
        failed = signature is None or signature != self.header["golden"]
        if failed:
            if result.failing == 0:
                result.first_fail = phase
                result.first_signature = signature or 0
            result.failing += 1
        result.last_signature = signature or 0
        result.record(self.cycle)
        self.check_cycle(ending=bool(self.last_flag or (self.config.stop_on_fail and failed)))


def run_program(config, memory, faults=None):
    return Controller(config, memory, faults).run()


# STATUS AND PATTERN ON EVERY CLOCK
def status_trace(result, config, after=4):
    """(STATUS[15:0], PATTERN) read with the access phase in each cycle from 1 to the end + after."""
    if result.cut or result.end is None or not result.steps:
        raise ModelError("a status trace needs a run that ends without a controller reset")
    end = result.end
    abort_from = config.abort_cycle + 1 if config.abort_cycle else None
    begins = [request - 1 for request in result.requests]
    advances = [c for c in result.compares if c < end]
    headers = [f for f in result.fetches if f < end]  # a header due in the end cycle is not read
    steps = result.steps

    trace = []
    state, since = ST_IDLE, 0
    index = 0
    for t in range(1, end + after + 1):
        while index < len(steps) and steps[index][0] <= t:
            since, state = steps[index]
            index += 1
        phase = sum(1 for c in advances if c < t)
        header = max((f for f in headers if f < t), default=0)
        pattern = sum(1 for a in begins if header <= a < t) % (1 << 24)
        if t > end:
            trace.append((phase << 8, pattern))
            continue
        shown = state
        if state == ST_CAPTURE and abort_from is not None and t >= abort_from and \
                any(since <= a < t for a in begins):
            shown = ST_STOP
        trace.append((1 | shown << 1 | phase << 8, pattern))
    return trace


# CASE DESCRIPTION
# Keys beyond the shared contract:
#   name      case name, default the file name without .json
#   faults    may also hold {"kind": "flip_cell", "chain", "cycle"}, which inverts the chain's tail
#             bit in that unload cycle of every unload (faults.hex kind 6, cycle in [21:9])
#   no_last   the last listed phase has no last-phase flag, and the records are placed to end at
#             word 255, so the next header read is of word 256 (start_address is then computed)
#   check     the model's own prediction must match, or the writer refuses the case. Any of
#             "pass" (bool), "failing", "first_fail", "phases_run", "errors" (list of
#             program, timeout, clock, aborted), "end_state" (wait, fetch, shift, capture,
#             flush, compare) and "unknown" (list of phases whose signature holds an X)
#   long      one last phase at L = 1 with too many patterns to run clock by clock. The schedule
#             comes from runs of one to three patterns, the signature from the array path, and no
#             shifts or requests are listed
# A phase's seed may be 0, to test the program error.
def _number(value):
    if isinstance(value, str):
        return int(value, 0) if value.lower().startswith("0x") else int(value, 16)
    return int(value)


class Case:
    def __init__(self, description, name=None):
        self.description = description
        self.name = description.get("name", name)
        self.m = description.get("m", 9)
        nch = chains_of(self.m)
        occ = description.get("occ", {})
        self.capture = occ_capture.from_case(description, nch)
        window = description.get("window", 64)
        if self.capture is not None and window == "bound":
            window = self.capture.window_bound(description.get("l", 1) * description.get("cadence", 1))
        self.config = Config(
            m=self.m,
            n=description.get("n", nch),
            length=description.get("l", 1),
            cadence=description.get("cadence", 1),
            window=window,
            start_address=description.get("start_address", 0),
            stop_on_fail=bool(description.get("stop_on_fail", False)),
            occ_mode=occ.get("mode", OCC_ANSWER),
            latency=occ.get("latency", 0),
            abort_cycle=description.get("abort_cycle", 0),
        )
        self.ctrl = description.get("ctrl", 0) | (4 if self.config.stop_on_fail else 0)
        self.seed = description.get("seed", 1)
        self.expect = description.get("expect", "exact")
        if self.expect not in ("exact", "fail"):
            raise ModelError(f"expect {self.expect}")
        self.watchdog = description.get("watchdog")
        self.fault_items = description.get("faults", [])
        for item in self.fault_items:
            if item.get("kind") not in FAULT_CODES:
                raise ModelError(f"fault kind {item.get('kind')}")
            if not 0 <= item["chain"] < nch:
                raise ModelError(f"fault chain {item['chain']}")
            if item["kind"] in CELL_FAULTS and not 0 <= item["cycle"] < 8192:
                raise ModelError(f"fault cycle {item['cycle']}")
        self.faults = Faults(self.fault_items)
        self.no_last = bool(description.get("no_last", False))
        self.check = description.get("check", {})
        self.config.check()
        if self.capture is not None:
            self.capture.check_geometry(self.config.n, self.config.length)
        self.build = build_of(self.m)
        self.phases = self.phase_settings(description.get("phases", []))
        self.layout()

    def phase_settings(self, phases):
        if not phases:
            raise ModelError("no phases")
        nch = chains_of(self.m)
        settings = Settings(nch)
        laid = []
        for index, phase in enumerate(phases):
            seed = _number(phase.get("seed", 1))
            patterns = phase.get("patterns", 1)
            if not 1 <= patterns <= 1 << 24 or not 0 <= seed <= MASK64:
                raise ModelError(f"phase {index}: seed or patterns")
            codes = mask = cells = None
            settings = settings.copy()
            if "weights" in phase:
                codes = self.weight_codes(phase["weights"], nch)
                settings.codes = codes
            if "mask" in phase:
                mask = 0
                for chain in phase["mask"]:
                    mask |= 1 << chain
                settings.mask = mask
            if "cells" in phase:
                cells = [tuple(cell) for cell in phase["cells"]]
                if len(cells) > CELLS or any(not (0 <= c < 512 and 0 <= k < 8192) for c, k in cells):
                    raise ModelError(f"phase {index}: cells")
                settings.cells = cells
            golden_key = phase.get("golden", "model")
            free = phase_signature(self.build, self.config.n, self.config.length, settings, seed, patterns,
                                   capture=self.capture)
            if golden_key == "model":
                golden = free
            elif golden_key == "model_flip":
                golden = free ^ 1
            else:
                golden = _number(golden_key)
            laid.append({"seed": seed, "patterns": patterns, "codes": codes, "mask": mask, "cells": cells,
                         "golden": golden, "free": free})
        return laid

    @staticmethod
    def weight_codes(weights, nch):
        if isinstance(weights, dict) and "all" in weights:
            if not 0 <= weights["all"] <= 7:
                raise ModelError("weights")
            return [weights["all"]] * nch
        if isinstance(weights, dict) and "random" in weights:
            rng = random.Random(weights["random"])
            return [rng.randrange(8) for _ in range(nch)]
        if isinstance(weights, list):
            if len(weights) > nch or any(not 0 <= code <= 7 for code in weights):
                raise ModelError("weights")
            return list(weights) + [0] * (nch - len(weights))
        raise ModelError("weights")

    def layout(self):
        words = []
        for index, phase in enumerate(self.phases):
            last = index == len(self.phases) - 1 and not self.no_last
            words += record_words(phase["seed"], phase["golden"], phase["patterns"], phase["codes"],
                                  phase["mask"], phase["cells"], last)
        if self.no_last:
            start = MEMORY_WORDS - len(words)
            if start < 0:
                raise ModelError("records longer than the memory")
            if "start_address" in self.description and self.description["start_address"] != start:
                raise ModelError(f"no_last needs start address {start}")
            self.config.start_address = start
        start = self.config.start_address
        self.memory = [0] * MEMORY_WORDS
        for offset, word in enumerate(words):
            if start + offset < MEMORY_WORDS:
                self.memory[start + offset] = word
        self.load_count = min(MEMORY_WORDS, start + len(words))

    def run(self):
        if self.description.get("long"):
            if self.capture is not None:
                raise ModelError("a long run takes no capture description")
            return long_run(self)
        controller = Controller(self.config, self.memory, self.faults, self.build, self.capture)
        result = controller.run()
        result.capture_pulses = controller.chains.pulses
        return result

    def verify(self, result):
        """Problems of the case as written, empty when it can be used."""
        problems = []
        if self.expect == "exact" and result.unknown_phases:
            problems.append(f"an X reaches the MISR in phase {result.unknown_phases[0]}, "
                            "the case must expect fail")
        if self.expect == "fail" and (result.passed or result.failing == 0):
            problems.append("expect fail, but the model predicts no failing phase")
        if self.capture is not None:
            needed = self.capture.window_needed([begin for begin, _ in result.captures])
            if self.config.window < needed:
                problems.append(f"window {self.config.window} is below {needed}, the clock controller's bound")
        check = self.check
        observed = {
            "pass": result.passed,
            "failing": result.failing,
            "first_fail": result.first_fail,
            "phases_run": result.phases_run,
            "errors": sorted(ERR_NAMES[e] for e in result.errors),
            "end_state": result.end_state,
            "unknown": result.unknown_phases,
        }
        for key, wanted in check.items():
            if key not in observed:
                problems.append(f"unknown check {key}")
            elif key == "errors" and sorted(wanted) != observed[key]:
                problems.append(f"errors {observed[key]}, case wants {sorted(wanted)}")
            elif key != "errors" and observed[key] != wanted:
                problems.append(f"{key} {observed[key]}, case wants {wanted}")
        return problems


# LONG RUNS
def with_patterns(memory, address, patterns):
    memory = list(memory)
    field = ((1 << 24) - 1) << HDR_COUNT
    memory[address] = (memory[address] & ~field) | ((patterns - 1) << HDR_COUNT)
    return memory


def long_run(case):
    """Result of a one-phase case whose patterns are too many to run clock by clock.

    The schedule comes from runs of one to three patterns, which must step by exactly one
    pattern period, and the signature from the array path. Shifts and requests are not listed.
    """
    config = case.config
    if (len(case.phases) != 1 or case.no_last or config.length != 1 or config.abort_cycle
            or config.reset_cycle is not None or config.occ_mode != OCC_ANSWER or case.fault_items):
        raise ModelError("a long run needs one last phase at L = 1, an answering clock controller, "
                         "and no abort, reset or fault")
    phase = case.phases[0]
    address = config.start_address
    short = [Controller(config, with_patterns(case.memory, address, count), None, case.build).run()
             for count in (1, 2, 3)]
    period = config.length * config.cadence + config.window + 1
    if any(run.errors or run.cut for run in short):
        raise ModelError("the short runs of a long case end with an error")
    if [b.end - a.end for a, b in zip(short, short[1:])] != [period, period]:
        raise ModelError("the short runs are not one pattern period apart")
    if [begin for begin, _ in short[2].captures] != [short[0].captures[0][0] + p * period for p in range(3)]:
        raise ModelError("the captures of the short runs are not one pattern period apart")

    patterns = phase["patterns"]
    signature = phase["free"]
    result = Result()
    result.end = short[0].end + (patterns - 1) * period
    result.end_state = COMPARE
    result.fetches = list(short[0].fetches)
    result.compares = [result.end]
    result.phases_run = 1
    result.signatures = [signature]
    result.last_signature = signature
    if signature != phase["golden"]:
        result.failing = 1
        result.first_signature = signature
    result.passed = result.failing == 0
    result.first_capture = short[0].captures[0][0]
    result.period = period
    result.patterns = patterns
    result.record(result.end)
    return result


def pattern_at(result, cycle):
    """PATTERN read in a cycle of a long run's phase: captures begun before it, modulo 2^24."""
    if cycle <= result.first_capture:
        return 0
    begun = min(result.patterns, (cycle - result.first_capture - 1) // result.period + 1)
    return begun % (1 << 24)


def load_case(path):
    with open(path) as handle:
        description = json.load(handle)
    name = os.path.splitext(os.path.basename(path))[0]
    return Case(description, name)
