import json
import os
import random

import numpy as np
import pytest

from model import lbist
from model.lb_gen import generate

CASES = os.path.join(os.path.dirname(os.path.dirname(os.path.abspath(__file__))), "tests", "cases", "lbist")
SPAN = 8192
U64 = np.uint64


@pytest.fixture(scope="module")
def table():
    return lbist.tables()


# INDEPENDENT LFSR ARITHMETIC
def forward(values):
    top = values >> U64(63)
    return (values << U64(1)) ^ (top * U64(0x1B))


def backward_functional(masks):
    # parity(m & A s) == parity(A^T m & s) for the PRPG step A
    low = masks & U64(0x1B)
    odd = (low ^ (low >> U64(1)) ^ (low >> U64(3)) ^ (low >> U64(4))) & U64(1)
    return (masks >> U64(1)) | (odd << U64(63))


def gf2_rank(vectors):
    rows = list(vectors)
    rank = 0
    for bit in range(64):
        pivot = next((r for r in rows if (r >> bit) & 1), None)
        if pivot is None:
            continue
        rows.remove(pivot)
        rows = [r ^ pivot if (r >> bit) & 1 else r for r in rows]
        rank += 1
    return rank


def first_orbit_hit(start, stepper, steps):
    """Smallest d in 1..steps with stepper^d(start[a]) in start, or None."""
    wanted = np.sort(start)
    values = start.copy()
    for d in range(1, steps + 1):
        values = stepper(values)
        where = np.searchsorted(wanted, values)
        where[where == len(wanted)] = 0
        if np.any(wanted[where] == values):
            return d
    return None


def test_transposed_step_reads_one_shift_later():
    rng = random.Random(5)
    for _ in range(200):
        state = rng.getrandbits(64)
        mask = rng.getrandbits(64)
        moved = int(backward_functional(np.array([mask], dtype=np.uint64))[0])
        assert lbist.parity(lbist.lfsr_step(state) & mask) == lbist.parity(state & moved)


def test_orbit_search_finds_a_planted_pair():
    rng = np.random.default_rng(3)
    values = rng.integers(1, 1 << 63, size=40, dtype=np.uint64)
    moved = values[7]
    for _ in range(300):
        moved = forward(np.array([moved], dtype=np.uint64))[0]
    assert first_orbit_hit(np.append(values, moved), forward, SPAN) == 300
    assert gf2_rank([1, 2, 3, 4]) == 3


# TABLES
def test_phase_shifter_outputs_independent(table):
    for chain in range(511):
        masks = [table.output_mask(chain, i) for i in range(4)]
        assert gf2_rank(masks) == 4, chain


def test_phase_shifter_outputs_far_apart(table):
    masks = np.array([table.output_mask(j, i) for j in range(511) for i in range(4)], dtype=np.uint64)
    assert len(set(masks.tolist())) == 2044
    assert first_orbit_hit(masks, backward_functional, SPAN - 1) is None


def test_compactor_columns(table):
    columns = []
    for chain in range(511):
        bits = table.column_bits[chain]
        assert len(set(bits)) == 3, chain
        columns.append(table.column(chain))
    assert len(set(columns)) == 511
    assert first_orbit_hit(np.array(columns, dtype=np.uint64), forward, SPAN) is None


# WEIGHTS
PROBABILITY = {0: 1 / 2, 1: 1 / 4, 2: 3 / 4, 3: 1 / 8, 4: 7 / 8, 5: 1 / 16, 6: 15 / 16, 7: 1 / 2}


def test_weight_density():
    # A chain's 65,536 inputs are taken as independent draws. Five standard deviations of the
    # binomial count leave about one false alarm in two million chains.
    shifts = 65536
    build = lbist.build_of(9)
    settings = lbist.Settings(511)
    settings.codes = [j % 8 for j in range(511)]
    groups = settings.code_groups()
    state = 0xD3A5C7E9B1F20486
    rows = bytearray()
    for _ in range(shifts):
        row = lbist.chain_inputs(build.shifter, groups, state, (1 << 511) - 1)
        rows += row.to_bytes(64, "little")
        state = lbist.lfsr_step(state)
    bits = np.unpackbits(np.frombuffer(bytes(rows), dtype=np.uint8).reshape(shifts, 64), axis=1,
                         bitorder="little")
    ones = bits[:, :511].sum(axis=0, dtype=np.int64)
    for code, p in PROBABILITY.items():
        chains = [j for j in range(511) if settings.codes[j] == code]
        sigma = (shifts * p * (1 - p)) ** 0.5
        for j in chains:
            assert abs(ones[j] - shifts * p) < 5 * sigma, (code, j, ones[j])
        total = ones[chains].sum()
        assert abs(total - len(chains) * shifts * p) < 5 * sigma * len(chains) ** 0.5, code


# MISR CANCELLATION
def closest_columns(table, chains=511):
    best = None
    for a in range(chains):
        for b in range(a + 1, chains):
            distance = (table.column(a) ^ table.column(b)).bit_count()
            if best is None or distance < best[0]:
                best = (distance, a, b)
    return best[1], best[2]


@pytest.mark.parametrize("gap", [1, SPAN - 1])
def test_closest_columns_do_not_cancel(table, gap):
    a, b = closest_columns(table)
    compactor = lbist.Compactor(table, 511)
    for first, second in ((a, b), (b, a)):
        errors = {0: 1 << first, gap: 1 << second}
        signature = 0
        for cycle in range(SPAN):
            signature = lbist.misr_step(signature, compactor.word(errors.get(cycle, 0)))
        assert signature != 0, (first, second, gap)


# Gap from the first inverted cell to the second, None for L - 1
INVERTED_CELL_GAPS = {"lb3_adjacent": 1, "lb3_distant": None, "lb3_same_cycle": 0, "m4_lb3_adjacent": 1,
                      "m4_lb3_distant": None}


@pytest.mark.parametrize("name", sorted(INVERTED_CELL_GAPS))
def test_inverted_cells_change_the_signature(table, name):
    case = lbist.load_case(os.path.join(CASES, name + ".json"))
    length = case.config.length
    assert [item["kind"] for item in case.fault_items] == ["flip_cell", "flip_cell"]
    (first, early), (second, late) = [(item["chain"], item["cycle"]) for item in case.fault_items]
    assert (first, second) == closest_columns(table, lbist.chains_of(case.m))
    gap = INVERTED_CELL_GAPS[name]
    assert late - early == (length - 1 if gap is None else gap)
    assert all(phase["mask"] is None and phase["cells"] is None for phase in case.phases)

    free = lbist.Controller(case.config, case.memory, None, case.build).run()
    faulty = case.run()
    assert free.passed and [phase["golden"] for phase in case.phases] == free.signatures
    assert faulty.failing == len(case.phases) and not faulty.unknown_phases

    # Compactor and MISR are linear, so the flips add the signature of their own error stream.
    compactor = lbist.Compactor(table, 511)
    errors = {early: 1 << first}
    errors[late] = errors.get(late, 0) ^ (1 << second)
    for phase, clean, seen in zip(case.phases, free.signatures, faulty.signatures):
        difference = 0
        for _ in range(phase["patterns"]):
            for cycle in range(length):
                difference = lbist.misr_step(difference, compactor.word(errors.get(cycle, 0)))
        assert difference != 0
        assert seen != clean and seen ^ clean == difference
    assert faulty.first_signature == faulty.signatures[0]
    assert faulty.last_signature == faulty.signatures[-1]


# CIRCUIT UNDER TEST
def test_capture_rule():
    chains = lbist.Chains(15, 5, 2)
    loads = [[1, 0, 0, 1, 1], [0, 1, 1, 0, 1]]  # loads[k][j]
    for k in range(2):
        chains.shift(sum(bit << j for j, bit in enumerate(loads[k])))
    chains.capture()
    for k in range(2):
        for j in range(5):
            want = loads[k][j] ^ loads[k][(j + 1) % 5] ^ loads[k][(j + 3) % 5] ^ int((5 * j + 3 * k) % 7 == 0)
            assert (chains.rows[k] >> j) & 1 == want


def test_stuck_and_x_at_the_tail():
    faults = lbist.Faults([{"kind": "stuck1", "chain": 2}, {"kind": "x_cell", "chain": 3, "cycle": 1},
                           {"kind": "x_chain", "chain": 0}])
    chains = lbist.Chains(15, 5, 3, faults)
    chains.capture()
    tails = [chains.shift(0) for _ in range(3)]
    assert all((tail >> 2) & 1 for tail, _ in tails)
    assert [unknown & 0b11111 for _, unknown in tails] == [0b00001, 0b01001, 0b00001]
    assert all(unknown >> 5 == (1 << 10) - 1 for _, unknown in tails)


# SCHEDULE
def one_phase(seed=0x1234, patterns=4, last=True, **fields):
    return lbist.record_words(seed, 0, patterns, last=last, **fields)


@pytest.mark.parametrize("cadence", range(1, 9))
def test_pattern_period(cadence):
    for length, window, latency in ((1, 16, 0), (7, 16, 8), (13, 40, 20)):
        config = lbist.Config(m=9, n=64, length=length, cadence=cadence, window=window, latency=latency)
        result = lbist.run_program(config, one_phase(patterns=5))
        starts = result.pattern_starts
        assert len(starts) == 5
        assert {b - a for a, b in zip(starts, starts[1:])} == {length * cadence + window + 1}
        shifts = [cycle for cycle, _ in result.shifts[:length]]
        assert {b - a for a, b in zip(shifts, shifts[1:])} <= {cadence}
        assert not result.errors


@pytest.mark.parametrize("latency", [0, 3, 9])
def test_handshake_cycles(latency):
    config = lbist.Config(m=4, n=15, length=3, window=16, latency=latency)
    result = lbist.run_program(config, one_phase(patterns=2))
    for (begin, complete), request in zip(result.captures, result.requests):
        assert request == begin + 1
        assert complete == begin + 8 + latency
    assert (lbist.ERR_TIMEOUT in result.errors) == (8 + latency > 16)


def test_signature_independent_of_timing():
    build = lbist.build_of(9)
    settings = lbist.Settings(511)
    settings.codes = [random.Random(4).randrange(8) for _ in range(511)]
    words = lbist.record_words(0xFEEDFACE, 0, 3, codes=settings.codes, last=True)
    want = lbist.phase_signature(build, 100, 11, settings, 0xFEEDFACE, 3)
    seen = set()
    for cadence in range(1, 9):
        for window, latency in ((16, 0), (16, 8), (40, 5), (16, 30), (1023, 700)):
            config = lbist.Config(m=9, n=100, length=11, cadence=cadence, window=window, latency=latency)
            result = lbist.run_program(config, words)
            assert result.phases_run == 1
            seen.add(result.last_signature)
    assert seen == {want}


def test_start_and_fetch_cycles():
    for flags, optional in (({}, 0), ({"mask": 1}, 2), ({"codes": [1] * 511, "mask": 0, "cells": []}, 9)):
        config = lbist.Config(m=9, n=32, length=2, cadence=1, window=16)
        result = lbist.run_program(config, one_phase(patterns=1, **flags))
        assert result.fetches == [1]
        assert result.shifts[0][0] == 1 + optional + 2 + 1
        assert result.end == result.shifts[-1][0] - 1 + 4


def test_abort_waits_for_the_handshake():
    config = lbist.Config(m=4, n=15, length=4, window=16, latency=2)
    probe = lbist.run_program(config, one_phase())
    begin, complete = probe.captures[1]
    for pending in range(begin + 1, complete + 1):
        config.abort_cycle = pending - 1
        result = lbist.run_program(config, one_phase())
        assert result.end == complete and result.errors == {lbist.ERR_ABORTED}
    config.abort_cycle = begin - 1
    result = lbist.run_program(config, one_phase())
    assert result.end == begin and len(result.requests) == 1


def test_program_errors():
    config = lbist.Config(m=4, n=15, length=2, window=16)
    result = lbist.run_program(config, one_phase(seed=0))
    assert (result.end, result.errors) == (2, {lbist.ERR_PROGRAM})
    config.start_address = 255
    memory = [0] * 255 + one_phase(mask=0)
    result = lbist.run_program(config, memory)
    assert (result.end, result.errors, result.phases_run) == (2, {lbist.ERR_PROGRAM}, 0)


def test_abort_hides_a_program_error():
    config = lbist.Config(m=4, n=15, length=2, window=16)
    memory = one_phase(last=False) + one_phase(seed=0)
    probe = lbist.run_program(config, memory)
    assert probe.errors == {lbist.ERR_PROGRAM} and probe.end == probe.fetches[-1] + 1
    config.abort_cycle = probe.end - 1
    result = lbist.run_program(config, memory)
    assert (result.end, result.errors, result.phases_run) == (probe.end, {lbist.ERR_ABORTED}, 1)


def test_limit():
    config = lbist.Config(m=4, n=15, length=2, window=16, occ_mode=lbist.OCC_STUCK_HIGH)
    result = lbist.run_program(config, one_phase())
    assert (result.end, result.errors, result.shifts) == (4097, {lbist.ERR_CLOCK}, [])
    config.occ_mode = lbist.OCC_SILENT
    result = lbist.run_program(config, one_phase())
    point = result.shifts[-1][0] - 1 + 1
    assert (result.end, result.errors) == (point + 4096, {lbist.ERR_CLOCK, lbist.ERR_TIMEOUT})


# STATUS ON EVERY CLOCK
# The trace is held against the schedule's own lists: shift decisions read shift or flush, request
# rises capture, compares drain and compare, and the run is busy exactly up to its end.
STATUS_RUNS = [
    (dict(length=3, cadence=1, window=16, latency=0), False),
    (dict(length=2, cadence=8, window=16, latency=20), False),
    (dict(length=4, cadence=3, window=40, latency=5, abort_cycle=60), False),  # in a load
    (dict(length=4, cadence=3, window=40, latency=5, abort_cycle=75), True),  # before the handshake completes
    (dict(length=2, cadence=2, window=16, latency=2, abort_cycle=42), True),  # after it, inside the window
    (dict(length=2, cadence=1, window=16, occ_mode=lbist.OCC_STUCK_HIGH), False),
]


@pytest.mark.parametrize("fields, stopping", STATUS_RUNS)
def test_status_trace_follows_the_schedule(fields, stopping):
    config = lbist.Config(m=4, n=15, **fields)
    memory = one_phase(patterns=2, last=False, mask=0) + one_phase(patterns=3)
    result = lbist.run_program(config, memory)
    trace = lbist.status_trace(result, config)
    assert len(trace) == result.end + 4

    def state(cycle):
        return (trace[cycle - 1][0] >> 1) & 7

    assert [status & 1 for status, _ in trace] == [1] * result.end + [0] * 4
    assert all(state(t) == lbist.ST_IDLE for t in range(result.end + 1, result.end + 5))
    assert state(1) == lbist.ST_WAIT
    for f in result.fetches:
        if f + 1 <= result.end:
            assert state(f + 1) == lbist.ST_FETCH
    flushes = {cycle for phase_end in result.compares
               for cycle, _ in result.shifts if phase_end - 4 - config.length * config.cadence < cycle < phase_end}
    for cycle, _ in result.shifts:
        assert state(cycle - 1) == (lbist.ST_FLUSH if cycle in flushes else lbist.ST_SHIFT)
    for request in result.requests:
        assert state(request) in (lbist.ST_CAPTURE, lbist.ST_STOP)
    for compare in result.compares:
        assert state(compare) == lbist.ST_COMPARE
        assert trace[compare][0] >> 8 == (trace[compare - 1][0] >> 8) + (compare < result.end)
    stops = [t for t in range(1, result.end + 1) if state(t) == lbist.ST_STOP]
    if stopping:
        assert stops == list(range(config.abort_cycle + 1, result.end + 1))
        assert result.errors == {lbist.ERR_ABORTED}
    else:
        assert not stops
    header = max(result.fetches, default=0)
    assert trace[-1][1] == len([r for r in result.requests if r > header])


# PROGRAM LAYOUT
def field(word, low, width):
    return (word >> low) & ((1 << width) - 1)


@pytest.mark.parametrize("flags", range(16))
def test_record_layout(flags):
    weights, mask, cells, last = (bool(flags & (1 << i)) for i in range(4))
    rng = random.Random(flags)
    codes = [rng.randrange(8) for _ in range(511)]
    mask_value = rng.getrandbits(511)
    cell_list = [(rng.randrange(512), rng.randrange(8192)) for _ in range(8)]
    words = lbist.record_words(0xABC, 0x5A5A, 77, codes if weights else None, mask_value if mask else None,
                               cell_list if cells else None, last)
    assert len(words) == 1 + 6 * weights + 2 * mask + cells
    header = words[0]
    assert field(header, 0, 64) == 0xABC and field(header, 64, 64) == 0x5A5A
    assert field(header, 128, 24) == 76
    assert [field(header, 152 + i, 1) for i in range(4)] == [weights, mask, cells, last]
    assert field(header, 156, 100) == 0

    position = 1
    if weights:
        vector = sum(words[position + i] << (256 * i) for i in range(6))
        assert [field(vector, 3 * j, 3) for j in range(511)] == codes
        position += 6
    if mask:
        assert words[position] | (words[position + 1] << 256) == mask_value
        position += 2
    if cells:
        word = words[position]
        for e, (chain, cycle) in enumerate(cell_list):
            assert field(word, 23 * e + 22, 1) == 1
            assert (field(word, 23 * e + 13, 9), field(word, 23 * e, 13)) == (chain, cycle)
        assert field(word, 184, 72) == 0

    settings = lbist.apply_words(lbist.Settings(511), lbist.decode_header(header), words[1:])
    assert settings.codes == (codes if weights else [0] * 511)
    assert settings.mask == (mask_value if mask else 0)
    assert settings.cells == (cell_list if cells else [])


# CASE WRITER
SMALL_CASES = ["m4_one_phase_pass", "abort_capture", "x_chain_unmasked", "prog_no_last", "reseed_256"]


@pytest.mark.parametrize("name", SMALL_CASES)
def test_writer_files(name, tmp_path):
    ok, line = generate(os.path.join(CASES, name + ".json"), str(tmp_path))
    assert ok, line
    assert line.startswith(f"{name}: ")
    folder = tmp_path / name

    def lines(file):
        return (folder / file).read_text().split()

    setup = [int(v, 16) for v in lines("setup.hex")]
    result = [int(v, 16) for v in lines("result.hex")]
    program = lines("program.hex")
    shifts = lines("shifts.hex")
    requests = [int(v, 16) for v in lines("requests.hex")]
    assert len(setup) == 14 and len(result) == 10
    assert len(program) == 256 and all(len(word) == 64 for word in program)
    assert len(shifts) == result[8] and len(requests) == result[9]
    assert all(len(row) == 136 for row in shifts)
    cycles = [int(row[:8], 16) for row in shifts]
    assert all(b > a for a, b in zip(cycles, cycles[1:]))
    assert all(b > a for a, b in zip(requests, requests[1:]))
    assert all(int(row[8:], 16) >> 511 == 0 for row in shifts)
    if cycles:
        assert cycles[-1] <= result[0]
    assert int(lines("faults.hex")[-1], 16) == 0
    with open(os.path.join(CASES, name + ".json")) as handle:
        description = json.load(handle)
    assert setup[9] == (1 if description.get("expect") == "fail" else 0)
    assert result[1] & 0b11 == 0b11


# A register reset is walked as an abort from its first cycle. The capture folder must still be
# running after the four reset cycles, the shift folder must end in the first, and both traces
# must reach past the reset with the phase number and PATTERN kept after the end.
@pytest.mark.parametrize("name", ["dir_m4_status_preset", "dir_lb_status_preset"])
def test_register_reset_walk_files(name, tmp_path):
    ok, line = generate(os.path.join(CASES, name + ".json"), str(tmp_path))
    assert ok, line
    with open(os.path.join(CASES, name + ".json")) as handle:
        description = json.load(handle)
    folders = [(tmp_path / name, description["abort_cycle"] + 1),
               (tmp_path / name / "shift", description["variants"]["shift"]["abort_cycle"] + 1)]
    for index, (folder, first) in enumerate(folders):
        end = int((folder / "result.hex").read_text().split()[0], 16)
        rows = [(int(row[:8], 16), int(row[8:16], 16), int(row[16:], 16))
                for row in (folder / "status.hex").read_text().split()]
        assert [cycle for cycle, _, _ in rows] == list(range(1, end + 17))
        states = {cycle: (status >> 1) & 7 for cycle, status, _ in rows}
        if index == 0:
            assert end >= first + 5 and all(states[t] == lbist.ST_STOP for t in range(first, end + 1))
        else:
            assert end == first and states[first] == lbist.ST_SHIFT
        at_end = rows[end - 1]
        assert at_end[1] >> 8 == 1 and at_end[2] > 0
        assert all((status, pattern) == (at_end[1] & ~0xF, at_end[2]) for _, status, pattern in rows[end:])


def test_writer_variants(tmp_path):
    ok, line = generate(os.path.join(CASES, "dir_m4_reset_edges.json"), str(tmp_path))
    assert ok, line
    silent = [int(v, 16) for v in (tmp_path / "dir_m4_reset_edges" / "silent" / "result.hex").read_text().split()]
    clock, timeout = 1 << lbist.ERR_CLOCK, 1 << lbist.ERR_TIMEOUT
    assert silent[7] == clock | timeout and silent[1] == 0x3 | (clock | timeout) << 4
    assert silent[9] == 1

    with open(os.path.join(CASES, "dir_m4_reset_edges.json")) as handle:
        description = json.load(handle)
    description["variants"] = {"longer": {"length": 3}}
    path = tmp_path / "bad.json"
    path.write_text(json.dumps(description))
    ok, line = generate(str(path), str(tmp_path))
    assert not ok and "cannot be changed" in line


def test_case_files_parse():
    for file in sorted(os.listdir(CASES)):
        if file.endswith(".json") and not file.startswith(("dir_", "sys_")):
            with open(os.path.join(CASES, file)) as handle:
                description = json.load(handle)
            assert description.get("phases"), file
            assert description.get("m", 9) in (4, 9), file
            assert file.startswith("m4_") == (description.get("m", 9) == 4), file


@pytest.mark.parametrize("prefix", ["", "m4_"])
def test_cadence_cases_share_their_signatures(prefix):
    signatures = set()
    periods = set()
    for cadence in range(1, 9):
        case = lbist.load_case(os.path.join(CASES, f"{prefix}cadence_{cadence}.json"))
        assert case.config.cadence == cadence
        result = case.run()
        assert result.passed
        signatures.add(tuple(result.signatures))
        periods.add(result.pattern_starts[1] - result.pattern_starts[0] - case.config.length * cadence)
    assert len(signatures) == 1
    assert periods == {case.config.window + 1}


# RUNS CUT BY A CONTROLLER RESET
@pytest.mark.parametrize("latency, abort", [(1, False), (12, False), (2, True)])
def test_cut_run_keeps_what_its_compares_recorded(latency, abort):
    config = lbist.Config(m=4, n=11, length=3, cadence=2, window=16, latency=latency)
    memory = (one_phase(seed=0x51, patterns=2, last=False) + one_phase(seed=0x52, patterns=1, last=False)
              + one_phase(seed=0x53, patterns=2))
    if abort:
        probe = lbist.run_program(config, memory)
        config.abort_cycle = probe.compares[1] + 5
    full = lbist.run_program(config, memory)
    assert len(full.events) == full.phases_run + (lbist.ERR_TIMEOUT in full.errors)
    for first in range(1, full.end + 3):
        config.reset_cycle = first
        cut = lbist.run_program(config, memory)
        config.reset_cycle = None
        assert cut.registers() == full.registers_at_reset(first), first
        if first <= full.end:
            assert cut.cut and cut.end == first - 1
            assert cut.registers()["RESULT"] & 0b110 == 0
            assert cut.phases_run == sum(c < first for c in full.compares)
            assert cut.shifts == [shift for shift in full.shifts if shift[0] < first]
        else:
            assert not cut.cut and cut.end == full.end


def test_cut_run_counts_the_compare_before_the_reset():
    config = lbist.Config(m=4, n=15, length=2, window=16)
    memory = lbist.record_words(0x77, 0x1234, 1, last=False) + one_phase(seed=0x78, patterns=1)
    full = lbist.run_program(config, memory)
    compare = full.compares[0]
    config.reset_cycle = compare
    assert lbist.run_program(config, memory).registers()["RESULT"] == 0x1
    config.reset_cycle = compare + 1
    registers = lbist.run_program(config, memory).registers()
    assert registers["RESULT"] == 0x1 | (1 << 16)
    assert registers["FAILS"] == 1 and registers["FIRST_SIG0"] == full.signatures[0] & 0xFFFFFFFF
    assert registers["LAST_SIG1"] == full.signatures[0] >> 32


# LONG PHASES
def test_misr_sum_and_powers():
    rng = random.Random(9)
    for count in (0, 1, 2, 3, 33, 64, 65, 1000, 4097):
        words = [rng.getrandbits(64) for _ in range(count)]
        signature = 0
        for word in words:
            signature = lbist.misr_step(signature, word)
        assert lbist.misr_sum(np.array(words, dtype=np.uint64)) == signature, count
    value = rng.getrandbits(64)
    stepped = value
    for power in range(300):
        assert lbist.times_x_power(value, power) == stepped
        stepped = lbist.lfsr_step(stepped)


@pytest.mark.parametrize("m, n", [(4, 15), (4, 1), (4, 2), (4, 4), (9, 33)])
def test_long_phase_matches_shift_by_shift(m, n):
    build = lbist.build_of(m)
    rng = random.Random(n)
    settings = lbist.Settings(build.chains)
    settings.codes = [rng.randrange(8) for _ in range(build.chains)]
    settings.mask = rng.getrandbits(n) & rng.getrandbits(n)
    settings.cells = [(rng.randrange(n), rng.randrange(2)) for _ in range(3)]
    for patterns in (1, 2, 7, 300):
        seed = rng.getrandbits(64) | 1
        slow = lbist.phase_signature(build, n, 1, settings, seed, patterns, fast=False)
        assert lbist.long_phase_signature(build, n, settings, seed, patterns) == slow


def test_long_run_matches_the_clock_by_clock_run():
    description = {"m": 4, "n": 15, "l": 1, "cadence": 1, "window": 16, "long": True,
                   "phases": [{"seed": "0x5eed24", "patterns": lbist.LONG_PATTERNS + 3,
                               "weights": {"random": 23}}]}
    case = lbist.Case(description, "long")
    long = case.run()
    full = lbist.Controller(case.config, case.memory, None, case.build).run()
    assert long.registers() == full.registers() and long.end == full.end and full.passed
    begins = [begin for begin, _ in full.captures]
    for cycle in (begins[0] - 1, begins[0], begins[0] + 1, begins[100] + 1, begins[-1], begins[-1] + 1,
                  full.end + 6):
        assert lbist.pattern_at(long, cycle) == sum(begin < cycle for begin in begins) % (1 << 24)
