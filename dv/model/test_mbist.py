import glob
import itertools
import json
import os
import random

import pytest

from model import mb_gen, mbist
from model.mbist import ModelError, RepairSet

CASES = os.path.join(os.path.dirname(os.path.dirname(os.path.abspath(__file__))), "tests", "cases", "mbist")


def run_case(steps, build="reduced", faults=None, **extra):
    data = {"name": "unit", "build": build, "steps": steps, "faults": faults or {}}
    data.update(extra)
    return mbist.Case(data).play()


# PROGRAM AND SCHEDULE
def test_march_c_minus_entries():
    texts = ["up w0", "up r0 w1", "up r1 w0", "down r0 w1", "down r1 w0", "up r0"]
    assert mbist.parse_table(texts)[:7] == mbist.MARCH_C_MINUS[:7]
    assert mbist.MARCH_C_MINUS[:6] == [0x00049, 0x00311, 0x00191, 0x00315, 0x00195, 0x00009]


@pytest.mark.parametrize("addr_w", [5, 11])
def test_march_c_minus_length(addr_w):
    n = 1 << addr_w
    entries = mbist.program_entries(mbist.MARCH_C_MINUS)
    assert mbist.pass_length(entries, [0], n) == 6 + 10 * n
    assert mbist.pass_length(entries, [0, 1, 2, 3], n) == 4 * (6 + 10 * n)
    ops = list(mbist.pass_ops(entries, [0], n, addr_w, False, 100))
    assert len(ops) == 10 * n
    assert ops[0].cycle == 101 and ops[-1].cycle == 100 + 6 + 10 * n - 1
    cycles = [op.cycle for op in ops]
    assert len(set(cycles)) == len(cycles)


def test_run_end_cycles():
    case = run_case([{"do": "run", "mode": "test", "select": [0]}])
    run = case.block.runs[0]
    assert run.end == run.start + 2 + 6 + 10 * 32 + 5
    case = run_case([{"do": "run", "mode": "repair", "select": [0, 1], "backgrounds": [0, 2]}])
    run = case.block.runs[0]
    length = 2 * (6 + 10 * 32)
    assert run.raw_end == run.start + 2 + length - 1 + 6
    assert run.verify_first == run.raw_end + 2
    assert run.end == run.verify_first + length - 1 + 6


def test_full_build_target():
    block = mbist.Block(4, 11, [[0] * 2048] * 4, {})
    config = mbist.RunConfig(mbist.MODE_TEST, 1, [0], False, False, True, list(mbist.MARCH_C_MINUS))
    block.begin(1000, config)
    assert block.runs[0].end == 1000 + 20493


def test_pause_and_six_op_schedule():
    table = ["up w0 r0 w1 r1 w0 r0", "pause 3", "down r0"]
    entries = mbist.program_entries(mbist.parse_table(table))
    assert mbist.pass_length(entries, [1], 32) == 1 + 6 * 32 + 1 + 8 + 1 + 32
    ops = list(mbist.pass_ops(entries, [1], 32, 5, False, 0))
    assert ops[6 * 32].cycle == 1 + 6 * 32 + 1 + 8 + 1


def test_program_errors():
    assert mbist.program_ok(mbist.MARCH_C_MINUS)
    assert not mbist.program_ok([0] * 16)
    assert not mbist.program_ok([mbist.encode_pause(3)] + [0] * 15)
    assert not mbist.program_ok([mbist.KIND_MARCH | 7 << 3] + [0] * 15)
    assert not mbist.program_ok([mbist.KIND_MARCH] + [0] * 15)
    assert not mbist.program_ok([0x49, 3] + [0] * 14)
    assert not mbist.program_ok([0x49, mbist.encode_pause(25)] + [0] * 14)
    assert mbist.program_ok([0x49, mbist.encode_pause(24)] + [0] * 14)
    assert mbist.program_ok([0x49, 0, 3] + [0] * 13)
    assert mbist.program_ok([0x49] * 16)


# BACKGROUNDS AND ORDERS
@pytest.mark.parametrize("width", [36, 38])
def test_backgrounds(width):
    full = (1 << width) - 1
    odd_bits = int("10" * (width // 2), 2)
    for row in range(8):
        assert mbist.background_word(0, row, width) == 0
        assert mbist.background_word(1, row, width) == (odd_bits ^ full if row & 1 else odd_bits)
        assert mbist.background_word(2, row, width) == (full if row & 1 else 0)
        assert mbist.background_word(3, row, width) == odd_bits
        for background in range(4):
            word = mbist.background_word(background, row, width)
            assert mbist.background_word(background, row, width, True) == word ^ full


@pytest.mark.parametrize("addr_w", [5, 11])
def test_address_orders(addr_w):
    n = 1 << addr_w
    for fast_row in (False, True):
        up = mbist.element_addresses(n, addr_w, False, fast_row)
        down = mbist.element_addresses(n, addr_w, True, fast_row)
        assert sorted(up) == list(range(n))
        assert down == up[::-1]
    assert mbist.element_addresses(n, addr_w, False, False) == list(range(n))
    rows = n >> 2
    fast = mbist.element_addresses(n, addr_w, False, True)
    assert [a >> 2 for a in fast[:rows]] == list(range(rows))
    assert all(a & 3 == 0 for a in fast[:rows])
    assert fast[rows] == 1


# COLUMN SHIFTER
def test_shifter_every_skip_set():
    rng = random.Random(3)
    skips = [()] + [(a,) for a in range(38)] + list(itertools.combinations(range(38), 2))
    for skip in skips:
        columns = mbist.column_map(list(skip))
        if len(skip) == 2:
            a, b = skip
            spec = [i if i < a else i + 1 if i < b - 1 else i + 2 for i in range(36)]
            assert columns == spec
        assert not set(columns) & set(skip)
        for _ in range(4):
            data = rng.getrandbits(36)
            word = mbist.shift_word(data, list(skip))
            assert mbist.unshift_word(word, list(skip)) == data
            assert word >> 38 == 0
            for column in set(range(38)) - set(columns):
                assert word >> column & 1 == 0


# REDUNDANCY ANALYSIS
def bits_of(*columns):
    return sum(1 << c for c in columns)


def random_stream(rng):
    rows = rng.sample(range(512), rng.randint(1, 6))
    hot_cols = rng.sample(range(38), rng.randint(1, 5))
    words = []
    for _ in range(rng.randint(1, 14)):
        shape = rng.random()
        row = rng.choice(rows)
        if shape < 0.45:
            bits = bits_of(rng.choice(hot_cols))
        elif shape < 0.75:
            bits = bits_of(*rng.sample(hot_cols + [rng.randrange(38)], 2)) or 1
        elif shape < 0.9:
            bits = bits_of(*rng.sample(range(38), 3))
        else:
            bits = bits_of(*rng.sample(range(38), rng.randint(4, 38)))
        words.append((row, bits))
    if rng.random() < 0.2:
        column = rng.choice(hot_cols)
        words += [(row, bits_of(column)) for row in rng.sample(range(512), rng.randint(3, 40))]
        rng.shuffle(words)
    if rng.random() < 0.15:
        row = rng.randrange(512)
        words += [(row, (1 << 38) - 1)] * 4
    return words


def random_live(rng):
    live = RepairSet()
    for slot in range(2):
        if rng.random() < 0.35:
            live.rows[slot] = [True, rng.randrange(512)]
        if rng.random() < 0.35:
            live.cols[slot] = [True, rng.randrange(38)]
    if live.cols[0][0] and live.cols[1][0] and live.cols[0][1] == live.cols[1][1]:
        live.cols[1] = [False, 0]
    return live


def check_stream(words, live, fresh):
    start = None if fresh else live
    outcome, solution, states = mbist.analyze(words, live, fresh)
    exists = mbist.repair_exists(words, start)
    if not words:
        assert outcome == mbist.OUT_NO_FAIL
        return outcome
    assert (outcome == mbist.OUT_REPAIRED) == exists
    if outcome == mbist.OUT_REPAIRED:
        assert solution.covers(words)
        base = 0 if fresh else live.size()
        assert solution.size() == base + mbist.fewest_spares(words, start)
        if not fresh:
            assert set(live.valid_rows()) <= set(solution.valid_rows())
            assert set(live.valid_cols()) <= set(solution.valid_cols())
        good = [s for s in states if not s.failed]
        assert solution.size() == min(s.repair.size() for s in good)
    else:
        assert solution is None and all(state.failed for state in states)
    return outcome


def test_analyzer_against_brute_force():
    rng = random.Random(11)
    outcomes = {mbist.OUT_REPAIRED: 0, mbist.OUT_UNREPAIRABLE: 0}
    for _ in range(4000):
        words = random_stream(rng)
        live = random_live(rng)
        fresh = rng.random() < 0.5
        outcomes[check_stream(words, live, fresh)] += 1
    assert min(outcomes.values()) > 500


def test_brute_force_literal():
    rng = random.Random(5)
    for _ in range(300):
        words = random_stream(rng)[:5]
        live = random_live(rng) if rng.random() < 0.5 else None
        assert mbist.repair_exists(words, live) == mbist.repair_exists_literal(words, live)


def order_stream(order):
    """A stream that only the analyzer of this order repairs."""
    words, extra = [], []
    for index, letter in enumerate(order):
        row = 10 * (index + 1)
        if letter == "R":
            words.append((row, bits_of(3 * index, 3 * index + 1, 3 * index + 2)))
        else:
            column = 20 + index
            words.append((row, bits_of(column)))
            extra += [(row + 1 + k, bits_of(column)) for k in range(3)]
    return words + extra


@pytest.mark.parametrize("number", range(6))
def test_stream_only_one_order_repairs(number):
    words = order_stream(mbist.ORDERS[number])
    outcome, solution, states = mbist.analyze(words)
    assert [not state.failed for state in states] == [n == number for n in range(6)]
    assert outcome == mbist.OUT_REPAIRED and solution.covers(words)
    assert mbist.repair_exists(words)


def test_uncovered_columns():
    two = [(5, bits_of(3, 9))]
    outcome, solution, _ = mbist.analyze(two)
    assert outcome == mbist.OUT_REPAIRED and solution.size() == 1 and solution.valid_rows() == [5]
    three_rows = [(1, bits_of(3, 9)), (2, bits_of(3, 9)), (3, bits_of(3, 9))]
    outcome, solution, states = mbist.analyze(three_rows)
    assert sorted(solution.valid_cols()) == [3, 9] and not solution.valid_rows()
    assert [s.failed for s in states] == [False, True, False, True, True, False]
    three = [(1, bits_of(0, 1, 2)), (2, bits_of(0, 1, 2)), (3, bits_of(0, 1, 2))]
    assert mbist.analyze(three)[0] == mbist.OUT_UNREPAIRABLE and not mbist.repair_exists(three)
    spare_columns = [(r, bits_of(36, 37)) for r in range(6)]
    outcome, solution, _ = mbist.analyze(spare_columns)
    assert outcome == mbist.OUT_REPAIRED and sorted(solution.valid_cols()) == [36, 37]


def test_one_spare_short():
    words = [(r, bits_of(4 + r % 2)) for r in range(6)] + [(40, bits_of(1, 2, 3)), (41, bits_of(7, 8, 9))]
    outcome, solution, _ = mbist.analyze(words)
    assert outcome == mbist.OUT_REPAIRED and solution.size() == 4 and mbist.repair_exists(words)
    short = words + [(42, bits_of(10, 11, 12))]
    assert mbist.analyze(short)[0] == mbist.OUT_UNREPAIRABLE and not mbist.repair_exists(short)
    live = RepairSet.of(rows=[40])
    assert mbist.analyze(words, live)[0] == mbist.OUT_REPAIRED
    live = RepairSet.of(rows=[50])
    assert mbist.analyze(words, live)[0] == mbist.OUT_UNREPAIRABLE and not mbist.repair_exists(words, live)


def test_live_set_start():
    live = RepairSet.of(rows=[7], cols=[2])
    states = [mbist.analyzer_start(n, live, False) for n in range(6)]
    assert sorted("".join(s.left) for s in states) == ["CR", "CR", "CR", "RC", "RC", "RC"]
    assert all(s.repair == live for s in states)
    fresh = [mbist.analyzer_start(n, live, True) for n in range(6)]
    assert all(s.repair.size() == 0 and len(s.left) == 4 for s in fresh)
    outcome, solution, _ = mbist.analyze([], live, False)
    assert outcome == mbist.OUT_NO_FAIL and solution == live


# FAULTS
def storage(*faults, n=32):
    return mbist.Storage([0] * n, [mbist.Fault.from_json(f) for f in faults])


def test_stuck_at_and_transition():
    cells = storage({"kind": "stuck_at", "a": 3, "b": 7, "v": 1},
                    {"kind": "transition", "a": 4, "b": 0, "edge": "rising"},
                    {"kind": "transition", "a": 5, "b": 1, "edge": "falling"})
    assert cells.read(1, 3) == 1 << 7
    cells.write(2, 3, 0)
    assert cells.read(3, 3) == 1 << 7
    cells.write(4, 4, 0b11)
    assert cells.read(5, 4) == 0b10
    cells.write(6, 5, 0b10)
    cells.write(7, 5, 0)
    assert cells.read(8, 5) == 0b10


def test_couplings():
    cells = storage({"kind": "coupling_idempotent", "a1": 1, "b1": 0, "edge": "rising", "a2": 9, "b2": 4, "v": 1},
                    {"kind": "coupling_state", "a1": 2, "b1": 3, "s": 1, "a2": 10, "b2": 5, "v": 1})
    cells.write(1, 1, 0)
    assert cells.read(2, 9) == 0
    cells.write(3, 1, 1)
    assert cells.read(4, 9) == 1 << 4
    cells.write(5, 9, 0)
    cells.write(6, 1, 1)
    assert cells.read(7, 9) == 0
    assert cells.read(8, 10) == 0
    cells.write(9, 2, 1 << 3)
    assert cells.read(10, 10) == 1 << 5
    assert cells.words[10] == 0
    same = storage({"kind": "coupling_idempotent", "a1": 1, "b1": 0, "edge": "rising", "a2": 1, "b2": 6, "v": 0})
    same.write(1, 1, 1 | 1 << 6)
    assert same.read(2, 1) == 1


def test_decoder_column_row_retention():
    cells = storage({"kind": "address_decoder", "a": 6, "a2": 12},
                    {"kind": "stuck_column", "b": 37, "v": 1},
                    {"kind": "dead_row", "r": 5},
                    {"kind": "retention", "a": 3, "b": 2, "v": 1, "t": 100})
    cells.write(1, 6, 0xF0)
    assert cells.words[6] == 0 and cells.read(2, 12) == 0xF0 | 1 << 37 and cells.read(2, 6) == 0xF0 | 1 << 37
    cells.write(3, 21, 0xFF)
    assert cells.read(4, 21) == 0
    cells.write(10, 3, 0)
    assert cells.read(110, 3) == 1 << 37
    assert cells.read(111, 3) == 1 << 37 | 1 << 2
    cells.write(120, 3, 0)
    assert cells.read(121, 3) == 1 << 37


def test_repaired_access_uses_spare_rows():
    memory = mbist.Memory([0] * 32, [mbist.Fault.from_json({"kind": "dead_row", "r": 2})])
    repair = RepairSet.of(rows=[2, 2], cols=[4])
    memory.repaired(5, True, 9, repair, 0xABC)
    assert memory.repaired(6, False, 9, repair, 0) == 0xABC
    assert memory.spare_written[0][1] and not memory.spare_written[1][1]
    with pytest.raises(ModelError):
        memory.repaired(7, False, 10, repair)
    memory.repaired(8, True, 1, repair, 1 << 4 | 1 << 35)
    assert memory.storage.words[1] == 1 << 5 | 1 << 36


# SPARE-ROW READS AT THE STORAGE
def test_spare_row_read_also_reads_the_storage():
    memory = mbist.Memory([0] * 32, [])
    repair = RepairSet.of(rows=[2])
    memory.repaired(5, True, 9, repair, 0x123)
    assert memory.repaired(6, False, 9, repair) == 0x123
    assert memory.repaired(7, False, 4, repair) == 0
    assert memory.trace == [(5, 1, 9, 0x123, False), (6, 0, 9, 0), (7, 0, 4, 0)]
    line = mb_gen.trace_line(*memory.trace[1])
    assert int(line[8:], 16) >> 60 == 0


@pytest.mark.parametrize("mode", ["repair", "verify"])
def test_every_verify_read_of_a_spare_row_reaches_the_storage(mode):
    steps = [{"do": "load_repair", "memory": 0, "rows": [2]},
             {"do": "run", "mode": mode, "fresh": False, "select": [0]}]
    case = run_case(steps, faults={"0": [{"kind": "dead_row", "r": 2}]})
    run = case.block.runs[0]
    first = run.verify_first if mode == "repair" else run.start + 2
    reads = [access for access in case.block.memories[0].trace
             if access[1] == 0 and access[0] > first and access[2] >> 2 == 2]
    assert len(reads) == 5 * 4
    assert all(len(access) == 4 for access in reads)
    assert run.passed


def test_functional_read_of_a_spare_row_reaches_the_storage():
    steps = [{"do": "load_repair", "memory": 0, "rows": [3]},
             {"do": "traffic", "memory": 0, "addresses": [12, 13, 20], "spacing": 1}]
    case = run_case(steps)
    reads = [access for access in case.block.memories[0].trace if access[1] == 0]
    assert [access[2] for access in reads] == [12, 13, 20]
    assert case.verify() == []


# RESULTS DURING A RUN
# March C- on the solid background in the reduced build: entry 1 reads address a in
# S + 36 + 2a, entry 3 in S + 166 + 2 (31 - a), entry 5 in S + 296 + a, and E is S + 333.
# A read issued in c is counted from c + 6.
STUCK_5 = {"0": [{"kind": "stuck_at", "a": 5, "b": 3, "v": 1}], "1": [{"kind": "stuck_column", "b": 7, "v": 1}]}
FIRST_5 = 0x80100005  # address 5, entry 1, raw pass, valid


def read_in_runs(before, step, reads, faults):
    """Repeats the run so that reads of adjacent cycles fall in different runs."""
    groups = []
    for at, reg, memory, value in sorted(reads):
        group = next((g for g in groups if all(abs(at - other["at"]) > 1 for other in g)), None)
        if group is None:
            group = []
            groups.append(group)
        group.append({"at": at, "reg": reg, "memory": memory, "expect": value})
    steps = []
    for group in groups:
        steps += [dict(item) for item in before]
        steps.append(dict(step, reads=group))
    return run_case(steps, faults=faults)


def test_results_in_a_test_run():
    before = [{"do": "run", "mode": "test", "select": [0, 1]}]
    step = {"do": "run", "mode": "test", "select": [0]}
    reads = [(2, "MEM_FAILS", 1, 0), (2, "MEM_FIRST", 1, 0), (2, "MEM_RESULT", 1, 0), (2, "MEM_FAILS", 0, 0),
             (2, "MEM_RESULT", 0, 0), (41, "MEM_RESULT", 0, 0), (42, "MEM_RESULT", 0, 8),
             (51, "MEM_FAILS", 0, 0), (52, "MEM_FAILS", 0, 1), (51, "MEM_FIRST", 0, 0),
             (52, "MEM_FIRST", 0, FIRST_5), (52, "MEM_FIRST_BITS0", 0, 8), (223, "MEM_FAILS", 0, 1),
             (224, "MEM_FAILS", 0, 2), (306, "MEM_FAILS", 0, 2), (307, "MEM_FAILS", 0, 3),
             (307, "MEM_FIRST", 0, FIRST_5), (200, "MEM_FAILS", 1, 0), (333, "MEM_RESULT", 0, 8),
             (334, "MEM_RESULT", 0, 8), (334, "MEM_FAILS", 1, 0), (333, "MEM_SOL_ROWS", 0, 0)]
    assert read_in_runs(before, step, reads, STUCK_5).verify() == []


def test_verdict_is_written_at_the_end():
    reads = [(42, "MEM_RESULT", 0, 8), (333, "MEM_RESULT", 0, 8), (334, "MEM_RESULT", 0, 0xC)]
    case = read_in_runs([], {"do": "run", "mode": "test", "select": [0]}, reads, {})
    assert case.verify() == []


def test_results_in_a_repair_run():
    # The raw pass ends in S + 333 and the verify pass begins in S + 335, where the raw pass's
    # compared flag still reads.
    step = {"do": "run", "mode": "repair", "fresh": True, "select": [0]}
    reads = [(52, "MEM_FAILS", 0, 1), (333, "MEM_RESULT", 0, 8), (334, "MEM_RESULT", 0, 0xA),
             (333, "MEM_SOL_ROWS", 0, 0), (334, "MEM_SOL_ROWS", 0, 0x8001), (334, "MEM_SOL_COLS", 0, 0),
             (335, "MEM_RESULT", 0, 0xA), (336, "MEM_RESULT", 0, 2), (374, "MEM_RESULT", 0, 2),
             (375, "MEM_RESULT", 0, 0xA),
             (400, "MEM_FAILS", 0, 3), (400, "MEM_FIRST", 0, FIRST_5), (666, "MEM_RESULT", 0, 0xA),
             (667, "MEM_RESULT", 0, 0xE), (500, "MEM_FAILS", 1, 0)]
    before = [{"do": "run", "mode": "test", "select": [0, 1]}]
    assert read_in_runs(before, step, reads, STUCK_5).verify() == []


def test_verify_fails_of_an_unrepairable_memory_during_the_run():
    faults = {"0": [{"kind": "stuck_column", "b": b, "v": 1} for b in (7, 9, 11)]}
    bits = 1 << 7 | 1 << 9 | 1 << 11
    step = {"do": "run", "mode": "repair", "fresh": True, "select": [0]}
    reads = [(41, "MEM_FIRST", 0, 0), (42, "MEM_FIRST", 0, 0x80100000), (42, "MEM_FIRST_BITS0", 0, bits),
             (333, "MEM_RESULT", 0, 8), (334, "MEM_RESULT", 0, 0xB), (334, "MEM_SOL_COLS", 0, 0),
             (374, "MEM_FAILS", 0, 96), (375, "MEM_FAILS", 0, 96 | 1 << 16), (375, "MEM_RESULT", 0, 0xB),
             (600, "MEM_FIRST", 0, 0x80100000), (667, "MEM_FAILS", 0, 96 | 96 << 16)]
    assert read_in_runs([], step, reads, faults).verify() == []


@pytest.mark.parametrize("pin", ["rst_n", "both"])
def test_start_with_s_plus_1_in_a_functional_reset_clears_the_results(pin):
    kept = False
    before = [{"do": "run", "mode": "test", "select": [0, 1]}]
    step = {"do": "run", "mode": "test", "select": [0], "reset": {"pin": pin, "at": -2, "cycles": 4}}
    reads = [(6, "MEM_FAILS", 0, 3 * kept), (8, "MEM_FAILS", 1, 96 * kept), (7, "MEM_FIRST", 0, FIRST_5 * kept),
             (9, "MEM_RESULT", 0, 8 * kept)]
    case = read_in_runs(before, step, reads, STUCK_5)
    assert case.verify() == []
    assert all(run.end == run.start + 1 for run in case.block.runs[1::2])


@pytest.mark.parametrize("pin, after", [("presetn", 0), ("rst_n", 1)])
def test_results_after_a_reset_in_the_run(pin, after):
    # The reset's first cycle is S + 100, so the fail counted from S + 52 is in the register.
    step = {"do": "run", "mode": "test", "select": [0], "reset": {"pin": pin, "at": 97, "cycles": 4}}
    reads = [(99, "MEM_FAILS", 0, 1), (104, "MEM_FAILS", 0, after), (106, "MEM_FIRST", 0, FIRST_5 * after),
             (108, "MEM_FAILS", 0, after)]
    assert read_in_runs([], step, reads, STUCK_5).verify() == []


# BLOCK BEHAVIOUR
def test_retention_found_only_with_pause():
    faults = {"0": [{"kind": "retention", "a": 13, "b": 20, "v": 1, "t": 600}]}
    steps = [{"do": "run", "mode": "test", "select": [0], "table": ["up w0", "pause 10", "up r0"]}]
    found = run_case(steps, faults=faults).block.runs[0].results[0]
    assert found.fails_raw == 1 and found.first[4] == 13 and found.first[5] == 1 << 20
    steps[0]["table"][1] = "pause 0"
    assert run_case(steps, faults=faults).block.runs[0].results[0].fails_raw == 0


def test_abort_end_and_live_set_kept():
    faults = {"0": [{"kind": "stuck_column", "b": 4, "v": 0}]}
    steps = [{"do": "run", "mode": "repair", "select": [0], "abort": 500}]
    case = run_case(steps, faults=faults)
    run = case.block.runs[0]
    assert run.aborted and run.end == run.start + 507 and not run.passed
    assert case.block.live[0].size() == 0
    assert run.results[0].outcome == mbist.OUT_REPAIRED
    status = [line for line in case.script if line[1] == 2 and line[3] == mbist.REG_STATUS][-1][4]
    assert status & 0x1D == 0x14


def test_program_error_sets_err_only():
    case = run_case([{"do": "run", "mode": "test", "select": [0], "backgrounds": []}])
    assert not case.block.runs and case.block.err == 1


def test_functional_traffic_and_drop():
    steps = [{"do": "run", "mode": "test", "select": [0],
              "traffic": [{"memory": 1, "count": 20, "at": 10}, {"memory": 0, "count": 2, "at": 40}]}]
    case = run_case(steps)
    run = case.block.runs[0]
    assert run.dropped and not run.passed and case.block.err == 1 << 8
    reads = [line for line in case.script if line[1] == 4 and line[2] == 0]
    assert all(line[4] == 0 for line in reads)


def test_saturating_count():
    table = ["up w0"] + ["up r0 r0 r0 r0 r0 r0"] * 6
    faults = {"0": [{"kind": "stuck_column", "b": 11, "v": 1}]}
    case = run_case([{"do": "run", "mode": "test", "select": [0], "table": table}], build="full", faults=faults)
    assert case.block.runs[0].results[0].fails_raw == 0xFFFF


def test_case_files_reduced():
    paths = sorted(glob.glob(os.path.join(CASES, "*.json")))
    if not paths:
        pytest.skip("no case files")
    checked = 0
    for path in paths:
        with open(path) as handle:
            data = json.load(handle)
        if data.get("build", "reduced") != "reduced":
            continue
        case = mbist.Case(data).play()
        assert case.verify() == [], data["name"]
        checked += 1
    assert checked > 0


# POWER-ON FLAG
POWER_FAULTS = {"0": [{"kind": "stuck_column", "b": 14, "v": 1}], "1": [{"kind": "dead_row", "r": 2}]}
BOTH_AT_0 = {"pin": "both", "at": 0, "cycles": 4}
FLAG = 1 << 5


def status_reads(case):
    """STATUS reads of a case by access cycle, as (value, pslverr)."""
    return {line[0] + 1: (line[4], line[5] >> 32) for line in case.script
            if line[1] == 2 and line[3] == mbist.REG_STATUS}


def test_flag_set_at_power_up_and_kept_by_either_reset():
    steps = [{"do": "read", "reg": "STATUS"},
             {"do": "reset", "pin": "presetn", "cycles": 4, "reads": [{"at": 2, "reg": "STATUS"},
                                                                     {"at": 8, "reg": "STATUS"}]},
             {"do": "reset", "pin": "rst_n", "cycles": 4, "reads": [{"at": 8, "reg": "STATUS"}]}]
    case = run_case(steps, faults=POWER_FAULTS)
    reads = status_reads(case)
    assert not case.block.runs and case.block.power_on_flag
    assert [value for value, error in reads.values() if not error] == [FLAG] * 4


def test_register_reset_after_power_on_run_starts_nothing():
    steps = [{"do": "power_on", "auto_at": 4, "reset": BOTH_AT_0},
             {"do": "reset", "pin": "presetn", "cycles": 6, "reads": [{"at": 12, "reg": "STATUS"}]},
             {"do": "auto", "level": 0}, {"do": "auto", "level": 1},
             {"do": "wait", "cycles": 100}, {"do": "read", "reg": "STATUS"}]
    case = run_case(steps, faults=POWER_FAULTS)
    assert len(case.block.runs) == 1 and case.block.runs[0].passed
    assert not case.block.power_on_flag
    assert case.block.live[0].valid_cols() == [14] and case.block.live[1].valid_rows() == [2]
    after = [value for cycle, (value, error) in status_reads(case).items() if cycle > case.block.runs[0].end]
    assert after[0] & FLAG == 0 and after[0] & 0x4E == 0x4E
    assert after[-2:] == [0, 0]


def test_reset_of_both_domains_sets_flag_and_clears_live():
    steps = [{"do": "power_on", "auto_at": 4, "reset": BOTH_AT_0},
             {"do": "reset", "pin": "both", "cycles": 5,
              "reads": [{"at": 2, "reg": "STATUS"}, {"at": 9, "reg": "STATUS"},
                        {"at": 11, "reg": "MEM_REPAIR_COLS", "memory": 0}]}]
    case = run_case(steps, faults=POWER_FAULTS)
    first, second = case.block.runs
    assert first.passed and second.passed and second.config.power_on
    fall = case.block.reg_reset[-1][0] - mbist.RESET_LAG
    assert second.start == fall + 5 + mbist.RESET_LAG
    reads = status_reads(case)
    assert reads[fall + 2] == (0x4E, 0)
    assert reads[fall + 9] == (FLAG | 0x43, 0)
    cols = [line[4] for line in case.script if line[1] == 2 and line[0] + 1 == fall + 11]
    assert cols == [0]


@pytest.mark.parametrize("length", [3, 4, 6, 7, 8, 30])
def test_register_reset_cuts_power_on_run_and_it_starts_again(length):
    at = 608
    steps = [{"do": "power_on", "auto_at": 4,
              "reset": [BOTH_AT_0, {"pin": "presetn", "at": at, "cycles": length}]}]
    case = run_case(steps, faults=POWER_FAULTS)
    cut, again = case.block.runs
    first = 1 + at + mbist.RESET_LAG
    assert cut.config.power_on and cut.aborted and not cut.completed
    assert cut.end == first - 1 + mbist.ABORT_END
    assert again.config.power_on and again.passed
    assert again.start == max(cut.end + 1, first + length)
    assert not case.block.power_on_flag


def test_functional_reset_cuts_power_on_run_and_it_starts_again():
    steps = [{"do": "power_on", "auto_at": 4,
              "reset": [BOTH_AT_0, {"pin": "rst_n", "at": 1500, "cycles": 5}]},
             {"do": "reset", "pin": "rst_n", "cycles": 4}, {"do": "wait", "cycles": 100}]
    case = run_case(steps, faults=POWER_FAULTS)
    cut, again = case.block.runs
    assert cut.aborted and cut.end == 1 + 1500 + mbist.RESET_LAG
    assert again.passed and again.start == cut.end + 5


def test_abort_clears_flag_from_the_next_cycle():
    steps = [{"do": "power_on", "auto_at": 4, "reset": BOTH_AT_0, "abort": 400,
              "reads": [{"at": 398, "reg": "STATUS"}, {"at": 402, "reg": "STATUS"}]},
             {"do": "reset", "pin": "presetn", "cycles": 5, "reads": [{"at": 10, "reg": "STATUS"}]},
             {"do": "wait", "cycles": 200}]
    case = run_case(steps, faults=POWER_FAULTS)
    assert len(case.block.runs) == 1 and case.block.runs[0].aborted
    reads = status_reads(case)
    assert reads[1 + 398][0] & FLAG and not reads[1 + 402][0] & FLAG
    assert not case.block.power_on_flag


def test_abort_of_another_run_keeps_flag():
    steps = [{"do": "run", "mode": "test", "select": [0], "abort": 100}, {"do": "auto", "level": 1}]
    case = run_case(steps)
    first, second = case.block.runs
    assert first.aborted and not first.config.power_on
    assert second.config.power_on and second.passed


def test_reset_pulse_below_three_cycles_refused():
    with pytest.raises(ModelError):
        run_case([{"do": "reset", "pin": "presetn", "cycles": 2}])


def keep_story():
    with open(os.path.join(CASES, "mb6_preset_keep.json")) as handle:
        return json.load(handle)


def test_keep_story_expects_no_run_after_the_register_reset():
    case = mbist.Case(keep_story()).play()
    assert case.verify() == []
    assert len(case.block.runs) == 2 and case.reads_intact > 0
    busy = [line for line in case.block.pin_lines(case.end) if line[1]]
    assert all(line[0] <= case.block.runs[-1].end for line in busy)


def test_keep_story_retention_needs_the_pause():
    short = mbist.Case(keep_story(), shorten_pauses=True).play()
    assert short.block.runs[1].results[0].solution.valid_rows() == []


def test_keep_story_fails_under_the_old_rule(monkeypatch):
    reset = mbist.Block.register_reset

    def old_rule(block, cycle):
        reset(block, cycle)
        block.power_on_flag = True

    monkeypatch.setattr(mbist.Block, "register_reset", old_rule)
    case = mbist.Case(keep_story()).play()
    problems = case.verify()
    assert any("runs, expected 2" in problem for problem in problems)
    assert any("returns 000000000" in problem for problem in problems)


@pytest.mark.parametrize("at, loose", [(608, 0), (1500, 2)])
def test_writes_in_flight_at_a_register_reset_are_marked(at, loose):
    steps = [{"do": "power_on", "auto_at": 4,
              "reset": [BOTH_AT_0, {"pin": "presetn", "at": at, "cycles": 40}]}]
    case = run_case(steps, faults=POWER_FAULTS)
    first = 1 + at + mbist.RESET_LAG
    for memory in case.block.memories:
        marked = [access for access in memory.trace if len(access) > 4 and access[4]]
        assert len(marked) == loose
        assert all(access[1] == 1 and first <= access[0] <= first + 2 for access in marked)


def test_loose_write_leaves_the_spare_word_undefined():
    memory = mbist.Memory([0] * 32, [])
    repair = RepairSet.of(rows=[1])
    memory.repaired(10, True, 5, repair, 0x123)
    assert memory.repaired(11, False, 5, repair) == 0x123
    memory.repaired(12, True, 5, repair, 0x456, loose=True)
    assert memory.storage.words[5] == 0x456
    with pytest.raises(ModelError):
        memory.repaired(13, False, 5, repair)


# REGISTER RESET AT THE END OF A RUN
POWER_END = 2630  # E of the reduced build's power-on run started in cycle 8


def power_on_with_preset(first, length=4):
    return [{"do": "power_on", "auto_at": 4,
             "reset": [BOTH_AT_0, {"pin": "presetn", "at": first - mbist.RESET_LAG - 1, "cycles": length}]}]


def test_power_on_end_cycle():
    case = run_case([{"do": "power_on", "auto_at": 4, "reset": BOTH_AT_0}], faults=POWER_FAULTS)
    assert (case.block.runs[0].start, case.block.runs[0].end) == (8, POWER_END)


@pytest.mark.parametrize("delta", [-1, 0])
def test_register_reset_up_to_the_end_cycle_cuts_the_power_on_run(delta):
    first = POWER_END + delta
    case = run_case(power_on_with_preset(first), faults=POWER_FAULTS)
    cut, again = case.block.runs
    assert not cut.completed and cut.aborted and cut.register_cut
    assert cut.end == (first + 6 if delta < 0 else POWER_END)
    assert all(live == RepairSet() for live in cut.live_after)
    assert again.config.power_on and again.passed
    assert again.start == max(cut.end + 1, first + 4)
    pins = case.block.pin_lines(case.end)
    assert [line[2] for line in pins if cut.start < line[0] <= again.start] == [0] * len(
        [line for line in pins if cut.start < line[0] <= again.start])


def test_register_reset_after_the_end_cycle_finds_the_run_completed():
    first = POWER_END + 1
    case = run_case(power_on_with_preset(first) + [{"do": "wait", "cycles": 50}], faults=POWER_FAULTS)
    assert len(case.block.runs) == 1 and case.block.runs[0].passed
    assert not case.block.power_on_flag
    assert case.block.live[0].valid_cols() == [14] and case.block.live[1].valid_rows() == [2]
    assert not case.block.done and case.block.results[0].outcome == mbist.OUT_NONE
    assert all(line[2] == 0 for line in case.block.pin_lines(case.end))


@pytest.mark.parametrize("delta", [-1, 0, 1])
def test_register_reset_at_the_end_of_a_software_repair_run(delta):
    probe = run_case([{"do": "run", "mode": "repair", "select": [0, 1]}], faults=POWER_FAULTS).block.runs[0]
    first = probe.end + delta
    step = {"do": "run", "mode": "repair", "select": [0, 1],
            "reset": {"pin": "presetn", "at": first - mbist.RESET_LAG - probe.start, "cycles": 4}}
    case = run_case([step, {"do": "wait", "cycles": 50}], faults=POWER_FAULTS)
    assert len(case.block.runs) == 1 and case.block.power_on_flag
    run = case.block.runs[0]
    assert run.completed == (delta > 0)
    assert (case.block.live[0].valid_cols() == [14]) == (delta > 0)
    assert all(result.outcome == mbist.OUT_NONE for result in case.block.results)


def test_abort_in_the_drain_of_a_register_reset_has_no_effect():
    first = 608
    steps = power_on_with_preset(first)
    steps[0]["abort"] = first + 3
    case = run_case(steps, faults=POWER_FAULTS)
    cut, again = case.block.runs
    abort = [line for line in case.script if line[1] == 1 and line[3] == mbist.REG_CTRL]
    assert [(line[0] + 1, line[5]) for line in abort] == [(first + 4, 0)]
    assert cut.end == first + 6 and again.start == first + 7 and again.passed
    assert not case.block.power_on_flag


def test_abort_before_a_register_reset_clears_the_flag():
    first = 608
    steps = power_on_with_preset(first)
    steps[0]["abort"] = first - 3
    case = run_case(steps, faults=POWER_FAULTS)
    assert len(case.block.runs) == 1 and case.block.runs[0].end == first - 2 + mbist.ABORT_END
    assert not case.block.power_on_flag


# REGISTER RESET FROM S + 1
def test_register_reset_from_s_plus_1_loses_a_software_start():
    steps = [{"do": "run", "mode": "test", "select": [0], "reset": {"pin": "presetn", "at": -2, "cycles": 4}},
             {"do": "wait", "cycles": 20}]
    case = run_case(steps)
    start = [line for line in case.script if line[1] == 1 and line[3] == mbist.REG_CTRL]
    assert [line[5] for line in start] == [0]
    assert not case.block.runs and case.block.lost_starts == [start[0][0] + 1]
    assert all(line[1] == 0 for line in case.block.pin_lines(case.end))
    assert case.block.err == 0 and case.block.power_on_flag


def test_register_reset_from_s_plus_1_loses_the_power_on_start():
    steps = [{"do": "power_on", "auto_at": 20, "reset": [BOTH_AT_0, {"pin": "presetn", "at": 18, "cycles": 4}]}]
    case = run_case(steps, faults=POWER_FAULTS)
    assert case.block.lost_starts == [21]
    assert len(case.block.runs) == 1 and case.block.runs[0].start == 26 and case.block.runs[0].passed


def test_register_reset_from_s_plus_2_aborts():
    case = run_case([{"do": "run", "mode": "test", "select": [0],
                      "reset": {"pin": "presetn", "at": -1, "cycles": 4}}])
    run = case.block.runs[0]
    assert run.aborted and run.end == run.start + 1 + mbist.ABORT_END


# RESET PULSES THAT MEET
LOADED_SETS = [{"do": "load_repair", "memory": 0, "rows": [3], "cols": [20]},
               {"do": "load_repair", "memory": 1, "rows": [1, 6], "cols": [0, 37]}]


@pytest.mark.parametrize("first_pin", ["rst_n", "presetn"])
@pytest.mark.parametrize("offset, met", [(1, True), (3, True), (4, True), (5, False), (8, False)])
def test_pulses_meet_when_both_pins_are_low_at_one_edge(first_pin, offset, met):
    other = "presetn" if first_pin == "rst_n" else "rst_n"
    steps = ([{"do": "power_on", "auto_at": 4, "reset": BOTH_AT_0, "abort": 200}] + LOADED_SETS
             + [{"do": "reset", "pulses": [{"pin": first_pin, "at": 0, "cycles": 5},
                                          {"pin": other, "at": offset, "cycles": 5}]}])
    case = run_case(steps, faults=POWER_FAULTS)
    runs = case.block.runs
    assert len(runs) == (2 if met else 1)
    if met:
        assert runs[1].analyses[0][1] == RepairSet() and runs[1].analyses[1][1] == RepairSet()
        assert runs[1].config.power_on and runs[1].passed
        assert runs[1].start == max(last for _, last, _, _ in case.block.pulses) + 1
        assert not case.block.power_on_flag
    else:
        assert case.block.live[0].valid_rows() == [3] and case.block.live[1].valid_cols() == [0, 37]
        assert not case.block.power_on_flag


def test_pulses_that_meet_clear_the_live_sets_with_mb_auto_low():
    steps = ([{"do": "power_on", "auto_at": 4, "reset": BOTH_AT_0, "abort": 200}, {"do": "auto", "level": 0}]
             + LOADED_SETS
             + [{"do": "reset", "pulses": [{"pin": "presetn", "at": 0, "cycles": 3},
                                          {"pin": "rst_n", "at": 2, "cycles": 3}]},
                {"do": "wait", "cycles": 20}])
    case = run_case(steps, faults=POWER_FAULTS)
    assert len(case.block.runs) == 1
    assert case.block.power_on_flag and all(live == RepairSet() for live in case.block.live)


# FUNCTIONAL RESET IN THE POWER-ON RUN
def test_functional_reset_shows_done_without_pass_until_the_restart():
    first, length = 604, 12
    steps = [{"do": "power_on", "auto_at": 4,
              "reset": [BOTH_AT_0, {"pin": "rst_n", "at": first - 4, "cycles": length}]}]
    case = run_case(steps, faults=POWER_FAULTS)
    cut, again = case.block.runs
    assert cut.end == first and again.start == first + length and again.passed
    pins = {line[0]: line[1:] for line in case.block.pin_lines(case.end)}
    assert pins[first] == (0, 0, 0, 0)
    assert pins[first + 1] == (0, 1, 0, 0)
    assert pins[again.start + 1] == (0, 0, 0, 0)
    assert not any(first + 1 < cycle <= again.start for cycle in pins)


# LATE MB_AUTO
def test_flag_waits_for_mb_auto_through_a_software_run():
    steps = [{"do": "reset", "pin": "both", "cycles": 4}, {"do": "wait", "cycles": 10},
             {"do": "run", "mode": "test", "select": [0]},
             {"do": "wait", "cycles": 30}, {"do": "power_on", "auto_at": 0}]
    case = run_case(steps, faults=POWER_FAULTS)
    software, power_on = case.block.runs
    assert not software.config.power_on and power_on.config.power_on and power_on.passed
    rise = [line[0] for line in case.script if line[1] == 5 and line[4] == 1]
    assert rise == [power_on.start] and power_on.start > software.end + 30


def test_listed_reads_are_checked():
    steps = [{"do": "read", "reg": "STATUS", "expect": FLAG},
             {"do": "read", "reg": "STATUS", "expect": 0},
             {"do": "reset", "pin": "presetn", "cycles": 4,
              "reads": [{"at": 4, "reg": "STATUS", "expect": 0, "error": 1}],
              "writes": [{"at": 6, "reg": "CTRL", "value": 1, "error": 0}]}]
    problems = run_case(steps).verify()
    assert len(problems) == 2
    assert "expected 0 pslverr 0" in problems[0] and "CTRL write" in problems[1]


# READ DATA DUE IN A FUNCTIONAL RESET
@pytest.mark.parametrize("pin, zeroed", [("rst_n", True), ("both", True), ("presetn", False)])
def test_read_data_due_in_a_reset_is_zero(pin, zeroed):
    steps = [{"do": "traffic", "memory": 0, "addresses": list(range(12)), "spacing": 1,
              "reset": {"pin": pin, "at": 13, "cycles": 5}}]
    case = run_case(steps)
    first, last = 17, 21
    writes = {line[3]: line[4] for line in case.script if line[1] == 3}
    reads = {line[0]: (line[3], line[4]) for line in case.script if line[1] == 4}
    assert sorted(reads) == list(range(13, 25))
    for cycle, (address, value) in reads.items():
        lost = zeroed and (first <= cycle + 2 <= last or first <= cycle <= last)
        assert value == (0 if lost else writes[address]), cycle
    storage = [access[0] for access in case.block.memories[0].trace if access[1] == 0]
    assert storage == [c for c in range(13, 25) if not (zeroed and first <= c <= last)]


def test_read_due_in_a_reset_needs_no_spare_word():
    steps = [{"do": "load_repair", "memory": 0, "rows": [1]},
             {"do": "traffic", "memory": 0, "addresses": [7], "reads_only": True, "at": 2,
              "reset": {"pin": "rst_n", "at": 1, "cycles": 4}}]
    case = run_case(steps)
    assert [line[4] for line in case.script if line[1] == 4] == [0]
    steps[1]["reset"]["at"] = 2
    with pytest.raises(ModelError):
        run_case(steps)


def test_reset_placed_after_a_read_that_falls_due_in_it_is_refused():
    steps = [{"do": "traffic", "memory": 0, "addresses": [3], "reads_only": True},
             {"do": "reset", "pin": "rst_n", "at": -4, "cycles": 4}]
    with pytest.raises(ModelError):
        run_case(steps)
    steps[1]["at"] = -3
    run_case(steps)


# RESET FROM S + 1 OF A START
@pytest.mark.parametrize("pin, status", [("both", FLAG), ("presetn", FLAG), ("rst_n", FLAG | 0x16)])
def test_reset_from_s_plus_1_and_the_status_bits(pin, status):
    steps = [{"do": "run", "mode": "test", "select": [0], "reset": {"pin": pin, "at": -2, "cycles": 4}},
             {"do": "wait", "cycles": 20}, {"do": "read", "reg": "STATUS", "expect": status}]
    case = run_case(steps)
    assert case.verify() == []
    assert case.block.started == (pin == "rst_n")
    assert all(line[1] == 0 for line in case.block.pin_lines(case.end))


def test_reset_of_both_domains_from_s_plus_1_of_the_power_on_start():
    steps = [{"do": "power_on", "auto_at": 4,
              "reset": [BOTH_AT_0, {"pin": "both", "at": 5, "cycles": 4}],
              "reads": [{"at": 12, "reg": "STATUS", "expect": FLAG}]}]
    case = run_case(steps, faults=POWER_FAULTS)
    assert case.verify() == []
    cut, again = case.block.runs
    assert (cut.start, cut.end, again.start) == (8, 9, 13)
    assert again.config.power_on and again.passed


# RESETS IN THE DRAIN OF AN ABORT
VERIFY_CUT = 2000  # a case offset in the verify pass of the power-on run that starts in cycle 8
RAW_CUT = 1000


def pin_at(case, cycle):
    """Pins (busy, done, pass, irq) in a cycle."""
    lines = [line for line in case.block.pin_lines(case.end) if line[0] <= cycle]
    return lines[-1][1:]


@pytest.mark.parametrize("delay", [3, 4, 5, 6])
def test_functional_reset_in_the_drain_of_a_register_reset_ends_the_run(delay):
    fall = 1 + VERIFY_CUT
    steps = [{"do": "power_on", "auto_at": 4,
              "reset": [BOTH_AT_0, {"pin": "presetn", "at": VERIFY_CUT, "cycles": 3},
                        {"pin": "rst_n", "at": VERIFY_CUT + delay, "cycles": 6}]}]
    case = run_case(steps, faults=POWER_FAULTS)
    cut, again = case.block.runs
    first = fall + mbist.RESET_LAG
    functional = first + delay
    assert cut.abort_at == first - 1 and cut.register_cut
    assert (cut.end, cut.busy_last, cut.reset_cut) == (functional, functional - 1, functional)
    assert not cut.completed and cut.aborted
    assert pin_at(case, functional - 1)[:2] == (3, 0) and pin_at(case, functional)[:2] == (0, 0)
    assert pin_at(case, functional + 1) == (0, 0, 0, 0)
    assert again.config.power_on and again.passed and again.start == functional + 6
    assert all(line[2] == 0 for line in case.block.pin_lines(case.end) if line[0] <= again.end)


@pytest.mark.parametrize("at, verify", [(RAW_CUT, False), (VERIFY_CUT, True)])
def test_status_in_the_drain_of_a_register_reset(at, verify):
    steps = [{"do": "power_on", "auto_at": 4,
              "reset": [BOTH_AT_0, {"pin": "presetn", "at": at, "cycles": 3},
                        {"pin": "rst_n", "at": at + 5, "cycles": 4}],
              "reads": [{"at": at - 2, "reg": "STATUS"}, {"at": at + 6, "reg": "STATUS"},
                        {"at": at + 8, "reg": "STATUS"}, {"at": at + 10, "reg": "STATUS"}]}]
    case = run_case(steps, faults=POWER_FAULTS)
    reads = status_reads(case)
    before, drain, functional, after = (reads[1 + at + offset] for offset in (-2, 6, 8, 10))
    assert before == (0x63 | int(verify) << 7, 0)
    assert drain == (FLAG | 1 | int(verify) << 7, 0)
    assert functional == (FLAG, 0)
    assert after == (FLAG, 0)


def test_verify_bit_of_a_verify_run_in_the_drain():
    steps = [{"do": "load_repair", "memory": 0, "rows": [3], "cols": [20]},
             {"do": "run", "mode": "verify", "select": [0],
              "reset": [{"pin": "presetn", "at": 100, "cycles": 4}],
              "reads": [{"at": 107, "reg": "STATUS"}, {"at": 109, "reg": "STATUS"}]}]
    case = run_case(steps)
    run = case.block.runs[0]
    reads = status_reads(case)
    assert reads[run.start + 107] == (FLAG | 0x81, 0)
    assert reads[run.start + 109] == (FLAG | 0x81, 0)
    assert not case.block.done and case.block.live[0] == RepairSet.of([3], [20])


def test_abort_in_the_drain_is_still_placed_with_a_functional_reset():
    steps = [{"do": "run", "mode": "repair", "select": [0, 1], "abort": 500,
              "reset": {"pin": "rst_n", "at": 501, "cycles": 4}}]
    case = run_case(steps, faults=POWER_FAULTS)
    run = case.block.runs[0]
    assert (run.abort_at, run.end, run.reset_cut) == (run.start + 500, run.start + 504, run.start + 504)
    assert run.aborted and not run.register_cut
    assert case.block.done and case.block.aborted and case.block.results[0].outcome == mbist.OUT_REPAIRED
    assert pin_at(case, run.end + 1) == (0, 1, 0, 0)


@pytest.mark.parametrize("length", [3, 5])
def test_register_reset_in_the_drain_of_an_abort_records_nothing(length):
    steps = [{"do": "run", "mode": "repair", "select": [0, 1], "abort": 500,
              "reset": {"pin": "presetn", "at": 499, "cycles": length}}, {"do": "wait", "cycles": 20}]
    case = run_case(steps, faults=POWER_FAULTS)
    run = case.block.runs[0]
    assert run.end == run.start + 507 and run.register_cut and run.register_first == run.start + 502
    assert not case.block.done and case.block.results[0].outcome == mbist.OUT_NONE
    assert all(line[2] == 0 for line in case.block.pin_lines(case.end))


# RESETS THAT MEET IN A RUN
def meeting_pulses(order, at):
    if order == "presetn first":
        return [{"pin": "presetn", "at": at, "cycles": 6}, {"pin": "rst_n", "at": at + 3, "cycles": 12}]
    if order == "rst_n first":
        return [{"pin": "rst_n", "at": at, "cycles": 10}, {"pin": "presetn", "at": at + 4, "cycles": 4}]
    return [{"pin": "both", "at": at, "cycles": 5}]


@pytest.mark.parametrize("order", ["presetn first", "rst_n first", "one edge"])
@pytest.mark.parametrize("at", [200, 500])
def test_resets_that_meet_in_a_software_repair_run(order, at):
    steps = ([{"do": "power_on", "auto_at": 4, "reset": BOTH_AT_0}] + LOADED_SETS
             + [{"do": "run", "mode": "repair", "select": [0, 1], "reset": meeting_pulses(order, at)}])
    case = run_case(steps, faults=POWER_FAULTS)
    first, cut, again = case.block.runs
    fall = cut.start + at
    functional = fall + mbist.RESET_LAG + (3 if order == "presetn first" else 0)
    assert first.passed and not cut.config.power_on and cut.aborted
    assert cut.end == functional and cut.busy_last == functional - 1
    assert again.config.power_on and again.passed
    assert again.start == max(last for _, last, _, _ in case.block.pulses) + 1
    assert all(analysis[1] == RepairSet() for analysis in again.analyses.values())
    assert (cut.live_after == [RepairSet(), RepairSet()]) == (order != "rst_n first")
    done = [line[0] for line in case.block.pin_lines(case.end) if cut.start < line[0] < again.start and line[2]]
    assert done == ([functional + 1] if order == "rst_n first" else [])
    assert not case.block.power_on_flag


@pytest.mark.parametrize("order", ["presetn first", "rst_n first", "one edge"])
def test_resets_that_meet_in_the_power_on_run(order):
    steps = [{"do": "power_on", "auto_at": 4, "reset": [BOTH_AT_0] + meeting_pulses(order, VERIFY_CUT)}]
    case = run_case(steps, faults=POWER_FAULTS)
    cut, again = case.block.runs
    functional = 1 + VERIFY_CUT + mbist.RESET_LAG + (3 if order == "presetn first" else 0)
    assert cut.end == functional and not cut.completed
    assert again.config.power_on and again.passed and not case.block.power_on_flag
    assert case.block.live[0].valid_cols() == [14] and case.block.live[1].valid_rows() == [2]


def test_functional_reset_in_the_last_cycle_of_a_register_reset_records_nothing():
    steps = [{"do": "power_on", "auto_at": 4,
              "reset": [BOTH_AT_0, {"pin": "presetn", "at": VERIFY_CUT, "cycles": 4},
                        {"pin": "rst_n", "at": VERIFY_CUT + 3, "cycles": 8}],
              "reads": [{"at": VERIFY_CUT + 7, "reg": "STATUS"}]}]
    case = run_case(steps, faults=POWER_FAULTS)
    cut, again = case.block.runs
    first, last = case.block.reg_reset[-1]
    assert cut.end == last and cut.register_cut
    assert status_reads(case)[last + 1] == (FLAG, 0)
    assert all(line[2] == 0 for line in case.block.pin_lines(case.end) if line[0] < again.end)


# FUNCTIONAL RESET IN THE DRAIN OF A CTRL ABORT THAT A REGISTER RESET MET
def abort_preset_rst_steps(functional_at, writes=None):
    step = {"do": "run", "mode": "repair", "select": [0, 1], "abort": 500,
            "reset": [{"pin": "presetn", "at": 499, "cycles": 3}, {"pin": "rst_n", "at": functional_at, "cycles": 4}],
            "reads": [{"at": functional_at + 3, "reg": "STATUS"}, {"at": functional_at + 5, "reg": "STATUS"}]}
    if writes is not None:
        step.update(reads=[], writes=writes)
    return [step, {"do": "wait", "cycles": 20}]


@pytest.mark.parametrize("functional_at", [502, 503, 504])
def test_functional_reset_in_the_drain_of_an_abort_met_by_a_register_reset_records_nothing(functional_at):
    case = run_case(abort_preset_rst_steps(functional_at), faults=POWER_FAULTS)
    run = case.block.runs[0]
    functional = run.start + functional_at + mbist.RESET_LAG
    assert run.register_cut and (run.end, run.reset_cut) == (functional, functional)
    reads = status_reads(case)
    assert reads[functional] == (FLAG, 0) and reads[functional + 2] == (FLAG, 0)
    assert not case.block.done and case.block.results[0].outcome == mbist.OUT_NONE
    assert all(line[2] == 0 and line[3] == 0 for line in case.block.pin_lines(case.end))
    assert pin_at(case, functional - 1)[0] == 3 and pin_at(case, functional)[0] == 0


def test_functional_reset_in_the_drain_of_an_abort_alone_reads_busy_in_its_first_cycle():
    steps = [{"do": "run", "mode": "repair", "select": [0, 1], "abort": 500,
              "reset": {"pin": "rst_n", "at": 501, "cycles": 4},
              "reads": [{"at": 504, "reg": "STATUS"}, {"at": 506, "reg": "STATUS"}]}]
    case = run_case(steps, faults=POWER_FAULTS)
    run = case.block.runs[0]
    reads = status_reads(case)
    assert run.end == run.start + 504
    assert reads[run.end] == (FLAG | 0x03, 0) and reads[run.end + 2] == (FLAG | 0x16, 0)


def test_configuration_write_in_the_first_cycle_of_that_functional_reset_is_not_predicted():
    for reg in ("MODE", "SELECT", "ELEM3", "MEM_REPAIR_ROWS"):
        write = {"at": 507, "reg": reg, "value": 0}
        with pytest.raises(ModelError, match="first cycle of a functional reset"):
            run_case(abort_preset_rst_steps(504, [write]), faults=POWER_FAULTS)
        write["at"] = 509
        assert run_case(abort_preset_rst_steps(504, [write]), faults=POWER_FAULTS).verify() == []


# ABORT OF THE POWER-ON RUN THAT HAS NO OTHER EFFECT
@pytest.mark.parametrize("pin", ["rst_n", "presetn"])
def test_abort_in_e_minus_1_clears_the_flag_when_a_reset_cuts_the_run_in_e(pin):
    steps = [{"do": "power_on", "auto_at": 4, "abort": POWER_END - 2,
              "reset": [BOTH_AT_0, {"pin": pin, "at": POWER_END - mbist.RESET_LAG - 1, "cycles": 4}]},
             {"do": "wait", "cycles": 100}]
    case = run_case(steps, faults=POWER_FAULTS)
    assert len(case.block.runs) == 1
    run = case.block.runs[0]
    assert run.end == POWER_END and not run.completed and run.abort_at is None
    assert not case.block.power_on_flag and all(live == RepairSet() for live in case.block.live)
    assert case.block.done == (pin == "rst_n") and case.block.aborted == (pin == "rst_n")


def test_abort_in_e_clears_the_flag_when_e_is_the_first_cycle_of_a_functional_reset():
    steps = [{"do": "power_on", "auto_at": 4, "abort": POWER_END - 1,
              "reset": [BOTH_AT_0, {"pin": "rst_n", "at": POWER_END - mbist.RESET_LAG - 1, "cycles": 4}]},
             {"do": "wait", "cycles": 100}]
    case = run_case(steps, faults=POWER_FAULTS)
    assert len(case.block.runs) == 1 and not case.block.power_on_flag


def test_functional_reset_in_e_without_an_abort_starts_the_power_on_run_again():
    steps = [{"do": "power_on", "auto_at": 4,
              "reset": [BOTH_AT_0, {"pin": "rst_n", "at": POWER_END - mbist.RESET_LAG - 1, "cycles": 4}]}]
    case = run_case(steps, faults=POWER_FAULTS)
    cut, again = case.block.runs
    assert cut.end == POWER_END and not cut.completed and again.passed


@pytest.mark.parametrize("offset", [-1, 0])
def test_abort_next_to_a_functional_reset_in_the_power_on_run(offset):
    fall = 1500
    first = 1 + fall + mbist.RESET_LAG
    steps = [{"do": "power_on", "auto_at": 4, "abort": first + offset - 1,
              "reset": [BOTH_AT_0, {"pin": "rst_n", "at": fall, "cycles": 6}]},
             {"do": "wait", "cycles": 100}]
    case = run_case(steps, faults=POWER_FAULTS)
    assert len(case.block.runs) == 1 and not case.block.power_on_flag
    run = case.block.runs[0]
    assert (run.end, run.reset_cut, run.busy_last) == (first, first, first - 1)
    assert pin_at(case, first + 1) == (0, 1, 0, 0) and pin_at(case, case.end) == (0, 1, 0, 0)


def test_abort_refused_in_a_register_reset_does_not_cut_the_run():
    first = 608
    steps = power_on_with_preset(first)
    steps[0]["abort"] = first - 1
    case = run_case(steps, faults=POWER_FAULTS)
    abort = [line for line in case.script if line[1] == 1 and line[3] == mbist.REG_CTRL]
    assert [(line[0] + 1, line[5]) for line in abort] == [(first, 1)]
    cut, again = case.block.runs
    assert cut.abort_at == first - 1 and cut.end == first - 1 + mbist.ABORT_END
    assert again.config.power_on and again.passed


def test_reset_of_both_domains_after_an_abort_sets_the_flag_again():
    first = 608
    steps = [{"do": "power_on", "auto_at": 4, "abort": first - 2,
              "reset": [BOTH_AT_0, {"pin": "both", "at": first - mbist.RESET_LAG - 1, "cycles": 4}]}]
    case = run_case(steps, faults=POWER_FAULTS)
    cut, again = case.block.runs
    assert cut.abort_at == first - 1 and cut.end == first
    assert again.config.power_on and again.passed and not case.block.power_on_flag


# DROPS NEXT TO A RESET
@pytest.mark.parametrize("pin, cycles, offset, kept", [
    ("rst_n", 4, -2, True), ("rst_n", 4, -1, False),
    ("presetn", 3, -2, False), ("presetn", 3, -1, False), ("presetn", 3, 0, False), ("presetn", 3, 1, False),
    ("presetn", 3, 2, True), ("presetn", 3, 3, True)])
def test_drop_is_lost_when_t_plus_1_falls_in_a_reset(pin, cycles, offset, kept):
    first = 100 + mbist.RESET_LAG
    steps = [{"do": "run", "mode": "test", "select": [0],
              "reset": {"pin": pin, "at": 100, "cycles": cycles},
              "traffic": [{"memory": 0, "at": first + offset, "addresses": [5], "reads_only": True}],
              "reads": [{"at": 120, "reg": "ERR", "expect": 0x100 if kept else 0}]}]
    case = run_case(steps)
    assert case.verify() == []
    drops = [line for line in case.script if line[1] == 4]
    assert len(drops) == 1 and drops[0][4] == 0
    assert case.block.err == (0x100 if kept else 0)


def test_program_error_whose_s_plus_1_falls_in_a_functional_reset_is_kept():
    steps = [{"do": "run", "mode_value": 0x113, "select": [0], "reset": {"pin": "rst_n", "at": -2, "cycles": 4}},
             {"do": "wait", "cycles": 10}]
    case = run_case(steps)
    assert not case.block.runs and case.block.err == 1


# STATUS BIT 7 OF AN ABORT AT THE END OF THE RAW PASS
@pytest.mark.parametrize("delta", [-3, -2, -1, 0, 1, 2])
def test_verify_bit_when_an_abort_meets_the_raw_pass_end(delta):
    block = mbist.Block(2, 5, [[0] * 32] * 2, {0: [mbist.Fault("stuck_column", b=14, v=1)]})
    config = mbist.RunConfig(mbist.MODE_REPAIR, 3, [0], False, False, True, list(mbist.MARCH_C_MINUS))
    start = 10
    raw_end = start + 2 + mbist.pass_length(mbist.program_entries(config.table), [0], 32) - 1 + mbist.DRAIN
    abort = raw_end + delta
    block.cuts.append((abort, "abort"))
    block.begin(start, config)
    run = block.runs[0]
    bits = {}
    for cycle in range(start + 1, abort + 10):
        block.advance(cycle)
        if cycle == abort:
            block.abort(cycle)
        bits[cycle] = block.status(cycle)
    staged = delta >= -1
    assert run.end == abort + mbist.ABORT_END
    assert (run.results[0].outcome == mbist.OUT_REPAIRED) == staged
    for cycle, value in bits.items():
        assert value & 1 == int(cycle <= run.end), cycle
        assert value >> 7 & 1 == int(delta >= 0 and raw_end < cycle <= run.end), cycle


# COMPARED FLAG OF AN ABORT AT THE END OF THE RAW PASS
# Repair run of {up w0} {up r0} on the solid background. With N words a pass takes 2 (1 + N)
# cycles from P0 = S + 2, the raw pass ends in E0 = P0 + 2 N + 7, the verify pass begins in
# P = E0 + 2, and a read of address a is issued in P0 + N + 2 + a and counted from 6 cycles later.
RAW_END_FAULTS = {0: [mbist.Fault("stuck_at", a=5, b=3, v=1)], 1: [mbist.Fault("stuck_column", b=7, v=1)]}


def raw_end_expected(c, n, nmem, start, abort, faults):
    """Registers in cycle c by the specification's rules, as (STATUS, [per memory dict])."""
    pass_first = start + 2
    raw_end = pass_first + 2 * (1 + n) - 1 + 6
    verify_first = raw_end + 2
    end = verify_first + 2 * (1 + n) - 1 + 6 if abort is None else abort + 7
    goes_on = abort is None or abort >= raw_end
    last = min(c, end)
    first_read_counted = pass_first + n + 2 + 6

    if goes_on and last >= verify_first + 1:
        compared = abort is None and last >= verify_first + n + 2 + 6
    else:
        compared = last >= first_read_counted
    status = 0x20 | 0x2 | int(c <= end) | int(goes_on and raw_end < c <= end) << 7
    if c > end:
        status |= 0x4 | (0x10 if abort is not None else 0x8)

    memories = []
    for k in range(nmem):
        faulty = faults and k in RAW_END_FAULTS
        fails = first = bits = rows = cols = 0
        if faulty and k == 0:
            fails = int(last >= first_read_counted + 5)
            first, bits = (0x80100005, 1 << 3) if fails else (0, 0)
            rows = 0x8001
        elif faulty:
            fails = max(0, min(n, last - first_read_counted + 1))
            first, bits = (0x80100000, 1 << 7) if fails else (0, 0)
            cols = 0x87
        outcome = (2 if faulty else 1) if c > raw_end else 0
        if c <= raw_end:
            rows = cols = 0
        good = c > end and abort is None and compared
        memories.append({"MEM_RESULT": outcome | int(good) << 2 | int(compared) << 3, "MEM_FAILS": fails,
                         "MEM_FIRST": first, "MEM_FIRST_BITS0": bits, "MEM_FIRST_BITS1": 0,
                         "MEM_SOL_ROWS": rows, "MEM_SOL_COLS": cols})
    return status, memories, raw_end, end


@pytest.mark.parametrize("build", ["reduced", "full"])
@pytest.mark.parametrize("faults", [False, True])
@pytest.mark.parametrize("delta", [-1, 0, 1, 2, None])
def test_compared_flag_when_an_abort_meets_the_raw_pass_end(build, faults, delta):
    nmem, addr_w = mbist.BUILDS[build]
    n = 1 << addr_w
    block = mbist.Block(nmem, addr_w, [[0] * n] * nmem, RAW_END_FAULTS if faults else {})
    start = 10
    for cycle, address, value in ((2, mbist.REG_MODE, 0x101), (4, mbist.REG_SELECT, (1 << nmem) - 1),
                                  (6, mbist.REG_ELEM, 0x49), (8, mbist.REG_ELEM + 4, 0x09)):
        assert block.apb_write(cycle, address, value) == 0
    raw_end = start + 2 + 2 * n + 7
    abort = None if delta is None else raw_end + delta
    if abort is not None:
        block.cuts.append((abort, "abort"))
    assert block.apb_write(start, mbist.REG_CTRL, 1) == 0
    run = block.runs[0]
    _, _, raw_end_spec, end = raw_end_expected(start, n, nmem, start, abort, faults)
    assert run.raw_end == raw_end_spec == raw_end
    assert run.end == end

    pass_first = start + 2
    if build == "reduced":
        cycles = set(range(start + 2, end + 4))
    else:
        cycles = set(range(pass_first + n + 6, pass_first + n + 16)) | set(range(raw_end - 3, raw_end + 12))
        cycles |= set(range(raw_end + n + 8, raw_end + n + 13)) | set(range(end - 2, end + 4))
        cycles = {c for c in cycles if c <= end + 3}
    if abort is not None:
        cycles.add(abort)
    for cycle in sorted(cycles):
        if cycle == abort:
            assert block.apb_write(cycle, mbist.REG_CTRL, 2) == 0
        status, memories, _, _ = raw_end_expected(cycle, n, nmem, start, abort, faults)
        assert block.apb_read(cycle, mbist.REG_STATUS) == (status, 0), cycle
        for k, wanted in enumerate(memories):
            for name, value in wanted.items():
                seen = block.apb_read(cycle, mbist.address_of(name, k))
                assert seen == (value, 0), (cycle, k, name)
    assert bool(run.aborted) == (abort is not None)
