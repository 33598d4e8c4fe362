#!/usr/bin/env python3

import argparse
import itertools
import os
import re
import sys

import gen_vectors as vectors

M = 9
PRIMITIVE_POLY = 0x211  # x^9 + x^4 + 1
MAX_REPORTS = 10
CASE_LINE = re.compile(r"[0-9a-f]{13}")
RECORD_LINE = re.compile(r"([0-9a-f]{5}) ([0-3]) ([0-9a-f]{3}) ([0-9a-f]{3})")


def read_lines(path, pattern, problems):
    try:
        with open(path) as handle:
            lines = handle.read().splitlines()
    except OSError as error:
        problems.append(f"cannot read {path}: {error.strerror}")
        return []
    parsed = []
    for number, line in enumerate(lines, 1):
        match = pattern.fullmatch(line.strip().lower())
        if match is None:
            problems.append(f"{path} line {number} not parsed: {line!r}")
        else:
            parsed.append(match)
    return parsed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--vectors", required=True, help="vector folder of the M = 9 unit run")
    parser.add_argument("--records", required=True, help="record dump of the same run")
    parser.add_argument("--workers", type=int, default=len(os.sched_getaffinity(0)))
    args = parser.parse_args()

    n = (1 << M) - 1
    problems = []
    field, alpha, pow1, pow3 = vectors.field_tables(M)
    if int(field.irreducible_poly) != PRIMITIVE_POLY or int(alpha) != 2:
        sys.exit(f"FAIL crosscheck: galois uses {field.irreducible_poly} with primitive element {alpha}")

    # INJECTED FAILURES
    # gen_vectors writes the singles in chain order, then the doubles in combination order.
    injected = [[j] for j in range(n)] + [list(pair) for pair in itertools.combinations(range(n), 2)]
    classes = [vectors.CLASS_SINGLE] * n + [vectors.CLASS_DOUBLE] * (len(injected) - n)

    # UNIT RUN FILES
    cases = [int(match.group(0), 16) for match in
             read_lines(os.path.join(args.vectors, "cases.hex"), CASE_LINE, problems)]
    records = [tuple(int(value, 16) for value in match.groups()) for match in
               read_lines(args.records, RECORD_LINE, problems)]
    if len(cases) < len(injected):
        problems.append(f"{len(cases)} cases, fewer than the {len(injected)} singles and doubles")
    if len(records) != len(cases):
        problems.append(f"{len(records)} records for {len(cases)} cases")
    for index, record in enumerate(records):
        if record[0] != index & 0xFFFFF:
            problems.append(f"record {index} carries pattern {record[0]}")
            break

    # GALOIS DECODER
    # A broken unit run is reported at once, because the decode takes several minutes.
    located = [] if problems else vectors.galois_decode(M, injected, args.workers)

    # COMPARISON
    checked = {vectors.CLASS_SINGLE: 0, vectors.CLASS_DOUBLE: 0}
    differences = []
    for index, (chains, cls, found) in enumerate(zip(injected, classes, located)):
        word = cases[index]
        s1, s3 = vectors.syndrome(chains, pow1, pow3)
        if (word >> 47, word & 0x1FF, (word >> 9) & 0x1FF, (word >> 18) & 0x1FF) != (cls, s1, s3, n):
            problems.append(f"case {index} is {word:013x}, not chains {chains} with N {n}")
            continue
        _, kind, chain_a, chain_b = records[index]
        record = (kind, chain_a, chain_b)
        expected = vectors.expected_record(found, n, s1, s3) if found is not None else None
        if found != chains or record != expected:
            differences.append(
                f"chains {chains}, S1 {s1:03x} S3 {s3:03x}, galois {found}, "
                f"record kind {kind} chains {chain_a} {chain_b}")
        checked[cls] += 1

    # RESULT
    singles, doubles = checked[vectors.CLASS_SINGLE], checked[vectors.CLASS_DOUBLE]
    if singles != n or doubles != len(injected) - n:
        problems.append("not every single and double failure was checked")
    for text in (problems + differences)[:MAX_REPORTS]:
        print(f"ERROR {text}")
    print(f"crosscheck M={M}: singles {singles}, doubles {doubles} decoded by galois with "
          f"{args.workers} processes and compared with the injected chains and the decoder records")
    if problems or differences:
        print(f"FAIL crosscheck: {len(differences)} differences, {len(problems)} other errors")
        sys.exit(1)
    print("PASS crosscheck")


if __name__ == "__main__":
    main()
