#!/usr/bin/env python3
"""Generate gd_lb_tables.vh, the phase shifter taps and compactor columns of the logic BIST controller.

Run without arguments to rewrite the table, or with --check to fail when the committed table
differs from a fresh generation or breaks a rule.
"""
import argparse
import os
import random
import sys

import numpy as np

CHAINS = 511
OUTPUTS = 4  # phase shifter outputs per chain
TAPS = 3  # PRPG stages per output, compactor bits per column
TAP_W = 6
WIDTH = 64
POLY_LOW = 0x1B  # x^64 + x^4 + x^3 + x + 1
SEPARATION = 8192  # longest chain
CANCEL_SPAN = 8192  # unload cycles between two errors that must not cancel
SEED = 0x6D6C6273
TABLE = os.path.join(os.path.dirname(os.path.abspath(__file__)), "gd_lb_tables.vh")
MASK64 = np.uint64((1 << 64) - 1)


# LFSR STEPS
# The PRPG and the MISR multiply their state by x modulo the polynomial. An output that XORs the
# stages in mask c reads, one shift later, what the mask (A^T)c reads now, so the outputs of the
# phase shifter walk along the sequence under the transposed step.
def step(states):
    top = states >> np.uint64(63)
    return ((states << np.uint64(1)) & MASK64) ^ (top * np.uint64(POLY_LOW))


def step_transposed(masks):
    low = masks & np.uint64(POLY_LOW)
    parity = (low ^ (low >> np.uint64(1)) ^ (low >> np.uint64(3)) ^ (low >> np.uint64(4))) & \
        np.uint64(1)
    return (masks >> np.uint64(1)) | (parity << np.uint64(63))


def orbit_clashes(vectors, stepper, span):
    """Indices of vectors whose first span states meet the states of another vector."""
    states = np.array(vectors, dtype=np.uint64)
    count = len(vectors)
    walk = np.empty((span, count), dtype=np.uint64)
    for distance in range(span):
        walk[distance] = states
        states = stepper(states)
    flat = walk.reshape(-1)
    owner = np.tile(np.arange(count), span)
    order = np.argsort(flat, kind="stable")
    same = flat[order][1:] == flat[order][:-1]
    clashes = set()
    for position in np.nonzero(same)[0]:
        first, second = owner[order[position]], owner[order[position + 1]]
        if first != second:
            clashes.add(int(max(first, second)))
    return clashes


# Scalar steps and their inverses, for the greedy choice below.
def parity_low(value):
    return (value ^ value >> 1 ^ value >> 3 ^ value >> 4) & 1


def forward(value):
    return ((value << 1) & ((1 << 64) - 1)) ^ (POLY_LOW if value >> 63 else 0)


def backward(value):
    low = value & 1
    return ((value ^ (POLY_LOW if low else 0)) >> 1) | (low << 63)


def forward_transposed(value):
    return (value >> 1) | (parity_low(value) << 63)


def backward_transposed(value):
    top = (value >> 63 ^ value ^ value >> 2 ^ value >> 3) & 1
    return ((value << 1) & ((1 << 64) - 1)) | top


# Two weight-3 vectors are too close only if one reaches the other within the span, and every
# weight-3 state on the way is recorded, so a candidate is checked by one set look-up. The exact
# check over every pair runs once on the finished table.
class Neighbourhood:
    def __init__(self, ahead, behind, span):
        self.ahead = ahead
        self.behind = behind
        self.span = span
        self.blocked = set()

    def free(self, vector):
        return vector not in self.blocked

    def add(self, vector):
        for stepper in (self.ahead, self.behind):
            value = vector
            for _ in range(self.span):
                if bin(value).count("1") == TAPS:
                    self.blocked.add(value)
                value = stepper(value)


def mask_of(taps):
    value = 0
    for tap in taps:
        value |= 1 << tap
    return value


def rank(vectors):
    rows = list(vectors)
    count = 0
    for bit in range(WIDTH):
        pivot = next((index for index, row in enumerate(rows) if row >> bit & 1), None)
        if pivot is None:
            continue
        row = rows.pop(pivot)
        rows = [other ^ row if other >> bit & 1 else other for other in rows]
        count += 1
    return count


def pick(rng, near, others):
    while True:
        taps = sorted(rng.sample(range(WIDTH), TAPS))
        masks = others + [mask_of(taps)]
        if near.free(masks[-1]) and rank(masks) == len(masks):
            near.add(masks[-1])
            return taps


# PHASE SHIFTER
def phase_shifter(rng):
    near = Neighbourhood(forward_transposed, backward_transposed, SEPARATION)
    chains = []
    for _ in range(CHAINS):
        outputs = []
        for _ in range(OUTPUTS):
            outputs.append(pick(rng, near, [mask_of(taps) for taps in outputs]))
        chains.append(outputs)
    return chains


# COMPACTOR COLUMNS
def compactor_columns(rng):
    near = Neighbourhood(forward, backward, CANCEL_SPAN + 1)
    columns = []
    for _ in range(CHAINS):
        columns.append(pick(rng, near, []))
    return columns


# OUTPUT
def literal(fields, field_width):
    value = 0
    for index, field in enumerate(fields):
        value |= field << (index * field_width)
    digits = (len(fields) * field_width + 3) // 4
    return "%d'h%0*x" % (len(fields) * field_width, digits, value)


def render(chains, columns):
    lines = [
        "// Phase shifter taps and compactor columns, generated by gd_lb_tables.py.",
        "",
        "// PHASE SHIFTER",
        "// Chain j, output i, tap t is the PRPG stage at bits",
        "// [72j + 18i + 6t +: 6]. Each output XORs its three stages.",
        "localparam [%d:0] LB_PS_TAPS = {" % (CHAINS * OUTPUTS * TAPS * TAP_W - 1),
    ]
    for chain in reversed(range(CHAINS)):
        taps = [tap for outputs in chains[chain] for tap in outputs]
        lines.append("  %s%s  // chain %d" % (literal(taps, TAP_W), "," if chain else "", chain))
    lines += [
        "};",
        "",
        "// COMPACTOR COLUMNS",
        "// Chain j drives the three compactor bits at [18j + 6t +: 6].",
        "localparam [%d:0] LB_COL_TAPS = {" % (CHAINS * TAPS * TAP_W - 1),
    ]
    for chain in reversed(range(CHAINS)):
        lines.append("  %s%s  // chain %d" % (literal(columns[chain], TAP_W), "," if chain else "",
                                                chain))
    lines.append("};")
    return "\n".join(lines) + "\n"


def generate():
    rng = random.Random(SEED)
    chains = phase_shifter(rng)
    columns = compactor_columns(rng)
    return render(chains, columns), chains, columns


def check(chains, columns):
    problems = []
    for index, outputs in enumerate(chains):
        if any(len(set(taps)) != TAPS for taps in outputs):
            problems.append("chain %d repeats a stage in one output" % index)
        if rank(mask_of(taps) for taps in outputs) != OUTPUTS:
            problems.append("chain %d outputs are linearly dependent" % index)
    masks = [mask_of(taps) for outputs in chains for taps in outputs]
    if orbit_clashes(masks, step_transposed, SEPARATION):
        problems.append("two phase shifter outputs are fewer than %d shifts apart" % SEPARATION)
    if orbit_clashes([mask_of(taps) for taps in columns], step, CANCEL_SPAN + 1):
        problems.append("two compactor columns cancel within %d unload cycles" % CANCEL_SPAN)
    return problems


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--check", action="store_true")
    args = parser.parse_args()
    text, chains, columns = generate()
    problems = check(chains, columns)
    if problems:
        print("\n".join(problems))
        return 1
    if args.check:
        try:
            with open(TABLE) as handle:
                committed = handle.read()
        except OSError:
            committed = None
        if committed != text:
            print("%s differs from a fresh generation" % TABLE)
            return 1
        print("gd_lb_tables.vh matches its generator")
        return 0
    with open(TABLE, "w") as handle:
        handle.write(text)
    print("wrote %s" % TABLE)
    return 0


if __name__ == "__main__":
    sys.exit(main())
