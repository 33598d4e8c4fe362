#!/usr/bin/env python3

import argparse
import itertools
import multiprocessing
import os
import random
import sys

import galois
import numpy as np

KIND_ONE, KIND_TWO, KIND_MORE = 1, 2, 3
CLASS_SINGLE, CLASS_DOUBLE, CLASS_THREE, CLASS_FOUR, CLASS_SHORT, CLASS_DIRECTED = range(6)

CODES = {9: (511, 493), 4: (15, 7)}
_code = None


def field_tables(m):
    """alpha^j and alpha^3j as integers, from galois."""
    n = (1 << m) - 1
    field = galois.GF(2**m)
    alpha = field.primitive_element
    powers = alpha ** np.arange(n)
    cubes = alpha ** (3 * np.arange(n))
    return field, alpha, [int(x) for x in powers], [int(x) for x in cubes]


def check_syndromes(m, field, alpha, pow1, pow3, rng):
    """galois's r(alpha) and r(alpha^3) must equal the column sums."""
    n = (1 << m) - 1
    for _ in range(20):
        chains = rng.sample(range(n), rng.randint(1, 4))
        received = np.zeros(n, dtype=int)
        for j in chains:
            received[n - 1 - j] = 1
        poly = galois.Poly(field(received))
        s1 = s3 = 0
        for j in chains:
            s1 ^= pow1[j]
            s3 ^= pow3[j]
        if int(poly(alpha)) != s1 or int(poly(alpha**3)) != s3:
            sys.exit(f"galois syndromes differ from the column sums for chains {chains}")


def decode_batch(args):
    """Corrected chains from galois's BCH decoder, None where it fails. Chain j is the coefficient of x^j."""
    global _code
    m, failures = args
    n, k = CODES[m]
    if _code is None:
        _code = galois.BCH(n, k)
    received = np.zeros((len(failures), n), dtype=np.uint8)
    for row, chains in enumerate(failures):
        for j in chains:
            received[row, n - 1 - j] = 1
    decoded, errors = _code.decode(galois.GF2(received), output="codeword", errors=True)
    decoded = np.asarray(decoded, dtype=np.uint8)
    results = []
    for row in range(len(failures)):
        if errors[row] <= 0:
            results.append(None)
        else:
            flipped = np.nonzero(decoded[row] != received[row])[0]
            results.append(sorted(n - 1 - int(i) for i in flipped))
    return results


def galois_decode(m, failures, workers):
    batch = 250
    jobs = [(m, failures[i : i + batch]) for i in range(0, len(failures), batch)]
    with multiprocessing.Pool(workers) as pool:
        parts = pool.map(decode_batch, jobs)
    return [r for part in parts for r in part]


def syndrome(chains, pow1, pow3):
    s1 = s3 = 0
    for j in chains:
        s1 ^= pow1[j]
        s3 ^= pow3[j]
    return s1, s3


def expected_record(located, chains_active, s1, s3):
    """Record rule: one or two located chains below N, otherwise more than two."""
    if located is not None and 1 <= len(located) <= 2 and max(located) < chains_active:
        if len(located) == 1:
            return KIND_ONE, located[0], 0
        return KIND_TWO, located[0], located[1]
    return KIND_MORE, s1, s3


def pack(cls, kind, a, b, chains_active, s1, s3):
    return (cls << 47) | (kind << 45) | (b << 36) | (a << 27) | (chains_active << 18) | (s3 << 9) | s1


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--m", type=int, choices=(9, 4), required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--random", type=int, default=10000, help="three- and four-chain cases each")
    parser.add_argument("--short", type=int, default=400, help="cases with N below 2^M - 1")
    parser.add_argument("--double-sample", type=int, default=1000, help="double failures also run through the decoder")
    parser.add_argument("--workers", type=int, default=len(os.sched_getaffinity(0)))
    args = parser.parse_args()

    rng = random.Random(args.seed)
    m = args.m
    n = (1 << m) - 1
    field, alpha, pow1, pow3 = field_tables(m)
    check_syndromes(m, field, alpha, pow1, pow3, rng)

    # FAILURE LISTS
    # (class, chains, N, expected chains known from the injection or None)
    cases = []
    if m == 4:
        cases.append((CLASS_DIRECTED, [7, 8], n, None))
        for size, cls in ((1, CLASS_SINGLE), (2, CLASS_DOUBLE), (3, CLASS_THREE), (4, CLASS_FOUR)):
            for chains in itertools.combinations(range(n), size):
                cases.append((cls, list(chains), n, None))
        for chains_active in range(1, n):
            for size in (1, 2):
                for chains in itertools.combinations(range(n), size):
                    cases.append((CLASS_SHORT, list(chains), chains_active, None))
    else:
        for j in range(n):
            cases.append((CLASS_SINGLE, [j], n, None))
        pairs = list(itertools.combinations(range(n), 2))
        sampled = set(rng.sample(range(len(pairs)), args.double_sample))
        for index, pair in enumerate(pairs):
            cases.append((CLASS_DOUBLE, list(pair), n, None if index in sampled else list(pair)))
        for size, cls in ((3, CLASS_THREE), (4, CLASS_FOUR)):
            for _ in range(args.random):
                cases.append((cls, sorted(rng.sample(range(n), size)), n, None))
        for _ in range(args.short):
            chains_active = rng.randint(32, n - 1)
            size = rng.randint(1, 2)
            # Half of the short cases keep every location below N.
            limit = chains_active if rng.random() < 0.5 else n
            cases.append((CLASS_SHORT, sorted(rng.sample(range(limit), size)), chains_active, None))

    # GALOIS DECODER
    to_decode = [i for i, case in enumerate(cases) if case[3] is None]
    located = galois_decode(m, [cases[i][1] for i in to_decode], args.workers)
    results = {}
    for i, found in zip(to_decode, located):
        cls, chains, _, _ = cases[i]
        if len(chains) <= 2 and found != chains:
            sys.exit(f"galois decodes chains {chains} as {found}")
        results[i] = found

    # VECTOR FILE
    os.makedirs(args.out, exist_ok=True)
    counts = [0] * 6
    with open(os.path.join(args.out, "cases.hex"), "w") as out:
        for i, (cls, chains, chains_active, known) in enumerate(cases):
            s1, s3 = syndrome(chains, pow1, pow3)
            if s1 == 0 and s3 == 0:
                sys.exit(f"chains {chains} give a zero syndrome")
            if cls == CLASS_DIRECTED and (s1, s3) != (int(alpha**11), int(alpha**5)):
                sys.exit("chains 7 and 8 do not give alpha^11 and alpha^5")
            found = results.get(i, known)
            kind, a, b = expected_record(found, chains_active, s1, s3)
            out.write(f"{pack(cls, kind, a, b, chains_active, s1, s3):013x}\n")
            counts[cls] += 1
    with open(os.path.join(args.out, "count.hex"), "w") as out:
        out.write(f"{len(cases):08x}\n")
    print(
        f"M={m}: {len(cases)} cases, singles {counts[CLASS_SINGLE]}, doubles {counts[CLASS_DOUBLE]}, "
        f"three {counts[CLASS_THREE]}, four {counts[CLASS_FOUR]}, short N {counts[CLASS_SHORT]}, "
        f"directed {counts[CLASS_DIRECTED]}, galois decodes {len(to_decode)}"
    )


if __name__ == "__main__":
    main()
