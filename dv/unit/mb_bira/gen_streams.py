#!/usr/bin/env python3
import argparse
import importlib
import os
import random
import sys
import time

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))

from model import mb_search  # noqa: E402

COLUMNS = 38
ORDERS = ("RRCC", "RCRC", "RCCR", "CRRC", "CRCR", "CCRR")
INIT_GAP = 6  # idle cycles from the init pulse to the earliest fail word of a raw pass
MAX_REPORTS = 10

CLASSES = (
    "empty",
    "random",
    "wide",
    "stuck_column",
    "dead_row",
    "mix",
    "one_order",
    "one_short",
    "spare_column",
    "live",
    "fresh_over_live",
    "long",
)
CLASS_SHARE = {
    "empty": 3,
    "random": 18,
    "wide": 10,
    "stuck_column": 9,
    "dead_row": 9,
    "mix": 12,
    "one_order": 10,
    "one_short": 8,
    "spare_column": 6,
    "live": 12,
    "fresh_over_live": 3,
}
LONG_STREAMS = 12


# REPAIR SET
class RepairSet:
    def __init__(self, rows=None, columns=None):
        self.rows = [list(entry) for entry in rows] if rows else [[0, 0], [0, 0]]
        self.columns = [list(entry) for entry in columns] if columns else [[0, 0], [0, 0]]

    def copy(self):
        return RepairSet(self.rows, self.columns)

    def valid_rows(self):
        return [value for valid, value in self.rows if valid]

    def valid_columns(self):
        return [value for valid, value in self.columns if valid]

    def size(self):
        return len(self.valid_rows()) + len(self.valid_columns())

    def pack(self, row_width):
        value = 0
        shift = 0
        for valid, row in self.rows:
            value |= (row | valid << row_width) << shift
            shift += row_width + 1
        for valid, column in self.columns:
            value |= (column | valid << 6) << shift
            shift += 7
        return value

    def text(self):
        rows = " ".join(f"r{value}" if valid else f"(r{value})" for valid, value in self.rows)
        columns = " ".join(f"c{value}" if valid else f"(c{value})" for valid, value in self.columns)
        return f"rows {rows} columns {columns}"


def unpack(value, row_width):
    rows = []
    for _ in range(2):
        rows.append([value >> row_width & 1, value & ((1 << row_width) - 1)])
        value >>= row_width + 1
    columns = []
    for _ in range(2):
        columns.append([value >> 6 & 1, value & 0x3F])
        value >>= 7
    return RepairSet(rows, columns)


def bit_list(bits):
    columns = []
    while bits:
        low = bits & -bits
        columns.append(low.bit_length() - 1)
        bits ^= low
    return columns


# SIX-ORDER ANALYZER
def remaining_order(order, spent_rows, spent_columns):
    entries = list(order)
    for letter, count in (("R", spent_rows), ("C", spent_columns)):
        for _ in range(count):
            entries.remove(letter)
    return entries


def run_order(order, words, start):
    repair = start.copy()
    entries = remaining_order(order, len(start.valid_rows()), len(start.valid_columns()))
    for row, bits in words:
        if row in repair.valid_rows():
            continue
        skip = 0
        for column in repair.valid_columns():
            skip |= 1 << column
        open_columns = bit_list(bits & ~skip)
        if not open_columns:
            continue
        if not entries:
            return None
        if entries[0] == "R":
            del entries[0]
            free = next(entry for entry in repair.rows if not entry[0])
            free[:] = [1, row]
            continue
        need = len(open_columns)
        if entries[:need] != ["C"] * need:
            return None
        del entries[:need]
        for column in open_columns:
            free = next(entry for entry in repair.columns if not entry[0])
            free[:] = [1, column]
    return repair


def six_orders(words, live, fresh):
    start = RepairSet() if fresh else live
    results = [run_order(order, words, start) for order in ORDERS]
    good = [(result.size(), number) for number, result in enumerate(results) if result is not None]
    solution = results[min(good)[1]] if good else None
    return results, solution


# MODEL ANALYZER
# Without the model's analyzer, the six orders here and the brute force are the references.
def load_model():
    try:
        model = importlib.import_module("model.mbist")
    except ModuleNotFoundError as error:
        if error.name != "model.mbist":
            raise
        return None
    return model if hasattr(model, "analyze") else None


def model_result(model, words, live, fresh):
    start = model.RepairSet([[bool(valid), value] for valid, value in live.rows],
                            [[bool(valid), value] for valid, value in live.columns])
    outcome, solution, _ = model.analyze(list(words), start, fresh)
    if solution is None:
        return outcome, None
    return outcome, RepairSet([[int(valid), value] for valid, value in solution.rows],
                              [[int(valid), value] for valid, value in solution.cols])


# FAULT SHAPES
class Builder:
    def __init__(self, rng, addr_w):
        self.rng = rng
        self.row_width = addr_w - 2
        self.rows = 1 << self.row_width

    def row(self):
        return self.rng.randrange(self.rows)

    def distinct_rows(self, count):
        return self.rng.sample(range(self.rows), min(count, self.rows))

    def bits(self, count, pool=range(COLUMNS)):
        value = 0
        for column in self.rng.sample(list(pool), count):
            value |= 1 << column
        return value

    def wide_bits(self):
        """A dead-row word, at least three failing columns."""
        while True:
            value = self.rng.getrandbits(COLUMNS) & self.rng.getrandbits(COLUMNS)
            if bin(value).count("1") >= 3:
                return value

    def stuck_column(self, column, rows, repeats=1):
        words = []
        for _ in range(repeats):
            for row in rows:
                for _ in range(self.rng.randint(1, 4)):
                    words.append((row, 1 << column))
        return words

    def dead_row(self, row):
        words = []
        for _ in range(self.rng.randint(1, 3)):
            for _ in range(self.rng.randint(1, 4)):
                words.append((row, self.wide_bits()))
        return words

    def singles(self, count, rows=None):
        return [(self.rng.choice(rows) if rows else self.row(), self.bits(1)) for _ in range(count)]

    def arrange(self, words):
        """Address order, reverse order, a shuffle, or as built."""
        choice = self.rng.randrange(4)
        words = list(words)
        if choice == 0:
            words.sort(key=lambda word: word[0])
        elif choice == 1:
            words.sort(key=lambda word: -word[0])
        elif choice == 2:
            self.rng.shuffle(words)
        return words

    def live_set(self, spent_rows, spent_columns, rows=(), columns=()):
        """A live set a register write can load, its entries taken from rows and columns when given."""
        rng = self.rng
        repair = RepairSet()
        for entry in repair.rows:
            entry[1] = rng.choice((0, rng.randrange(self.rows)))
        for entry in repair.columns:
            entry[1] = rng.choice((0, rng.randrange(64)))
        row_slots = [0, 1] if spent_rows == 2 else [rng.randrange(2)] if spent_rows else []
        for slot in row_slots:
            repair.rows[slot] = [1, rng.choice(rows) if rows and rng.random() < 0.8 else self.row()]
        if spent_rows == 2 and rng.random() < 0.1:
            repair.rows[1][1] = repair.rows[0][1]
        column_slots = [0, 1] if spent_columns == 2 else [rng.randrange(2)] if spent_columns else []
        chosen = []
        for slot in column_slots:
            pool = [column for column in columns if column not in chosen]
            if not pool or rng.random() < 0.2:
                pool = [column for column in range(COLUMNS) if column not in chosen]
            chosen.append(rng.choice(pool))
            repair.columns[slot] = [1, chosen[-1]]
        return repair


# STREAM CLASSES
def make_random(b):
    pool = b.distinct_rows(b.rng.randint(1, 6))
    words = []
    for _ in range(b.rng.randint(1, 12)):
        row = b.rng.choice(pool) if b.rng.random() < 0.8 else b.row()
        words.append((row, b.bits(b.rng.choice((1, 1, 1, 2, 3)))))
    return words


def make_wide(b):
    """Words with two and three open columns, among a few rows and columns."""
    rows = b.distinct_rows(b.rng.randint(1, 4))
    columns = b.rng.sample(range(COLUMNS), b.rng.randint(2, 6))
    words = []
    for _ in range(b.rng.randint(1, 6)):
        count = b.rng.choice((2, 2, 3, 3, 1))
        words.append((b.rng.choice(rows), b.bits(min(count, len(columns)), columns)))
    return words


def make_stuck_column(b):
    words = []
    for column in b.rng.sample(range(COLUMNS), b.rng.choice((1, 1, 2, 2, 3))):
        rows = b.distinct_rows(b.rng.randint(3, min(b.rows, 16)))
        words += b.stuck_column(column, rows, b.rng.randint(1, 2))
    if b.rng.random() < 0.3:
        words += b.singles(b.rng.randint(1, 2))
    return b.arrange(words)


def make_dead_row(b):
    words = []
    for row in b.distinct_rows(b.rng.choice((1, 1, 2, 2, 3))):
        words += b.dead_row(row)
    if b.rng.random() < 0.3:
        words += b.singles(b.rng.randint(1, 2))
    return b.arrange(words)


def make_mix(b):
    words = []
    rows = b.distinct_rows(b.rng.randint(0, 2))
    for row in rows:
        words += b.dead_row(row)
    for column in b.rng.sample(range(COLUMNS), b.rng.randint(0, 2)):
        words += b.stuck_column(column, b.distinct_rows(b.rng.randint(3, min(b.rows, 10))))
    words += b.singles(b.rng.randint(0, 3), rows or None)
    if b.rng.random() < 0.4:
        words.append((b.row(), b.bits(b.rng.randint(2, 3))))
    if not words:
        words = b.singles(1)
    return b.arrange(words)


def make_spare_column(b):
    words = []
    for column in b.rng.sample((36, 37), b.rng.randint(1, 2)):
        if b.rng.random() < 0.5:
            words += b.stuck_column(column, b.distinct_rows(b.rng.randint(3, min(b.rows, 8))))
        else:
            words.append((b.row(), 1 << column))
    if b.rng.random() < 0.5:
        words.append((b.row(), b.bits(1, (35, 36, 37)) | b.bits(1, range(36))))
    if b.rng.random() < 0.5:
        words += make_random(b)
    return b.arrange(words)


def make_one_order(b, order):
    """A short stream that only analyzer number order repairs."""
    rows = b.distinct_rows(4)
    columns = b.rng.sample(range(COLUMNS), 6)
    for _ in range(20000):
        words = []
        for _ in range(b.rng.randint(2, 5)):
            words.append((b.rng.choice(rows), b.bits(b.rng.choice((1, 1, 2, 2, 3)), columns)))
        results = [run_order(name, words, RepairSet()) for name in ORDERS]
        good = [number for number, result in enumerate(results) if result is not None]
        if good == [order]:
            return words
    return None


def make_one_short(b):
    """Unrepairable with the spares left, repairable with one more row or one more column."""
    for _ in range(1000):
        shape = b.rng.randrange(4)
        words = []
        if shape == 0:
            for row in b.distinct_rows(3):
                words += b.dead_row(row)
        elif shape == 1:
            for column in b.rng.sample(range(COLUMNS), 3):
                words += b.stuck_column(column, b.distinct_rows(b.rng.randint(3, min(b.rows, 8))))
        elif shape == 2:
            for row in b.distinct_rows(b.rng.randint(1, 3)):
                words += b.dead_row(row)
            for column in b.rng.sample(range(COLUMNS), b.rng.randint(1, 3)):
                words += b.stuck_column(column, b.distinct_rows(b.rng.randint(3, min(b.rows, 8))))
        else:
            words = make_random(b) + make_wide(b)
        if mb_search.repair_exists(words):
            continue
        if mb_search.repair_exists(words, 3, 2) or mb_search.repair_exists(words, 2, 3):
            return b.arrange(words)
    return None


def spent_short(words, live):
    """The live set's spares make it unrepairable, one more spare would do."""
    free_rows = 2 - len(live.valid_rows())
    free_columns = 2 - len(live.valid_columns())
    covered = (live.valid_rows(), live.valid_columns())
    if mb_search.repair_exists(words, free_rows, free_columns, *covered):
        return False
    return mb_search.repair_exists(words, free_rows + 1, free_columns, *covered) or \
        mb_search.repair_exists(words, free_rows, free_columns + 1, *covered)


def make_live(b):
    """A stream against spent spares: the live set may already cover faults or only use spares up."""
    words = b.rng.choice((make_random, make_wide, make_stuck_column, make_dead_row, make_mix))(b)
    spent_rows = b.rng.randint(0, 2)
    spent_columns = b.rng.randint(0, 2)
    if spent_rows + spent_columns == 0:
        spent_rows = 1
    fault_rows = sorted({row for row, _ in words})
    fault_columns = sorted({column for _, bits in words for column in bit_list(bits)})
    if b.rng.random() < 0.6:
        live = b.live_set(spent_rows, spent_columns, fault_rows, fault_columns)
    else:
        live = b.live_set(spent_rows, spent_columns)
    return words, live


def make_long(b):
    """The raw pass of March C- on one background, over stuck columns, dead rows and one weak cell."""
    stuck = [(column, b.rng.randrange(2)) for column in b.rng.sample(range(COLUMNS), b.rng.randint(1, 3))]
    dead = b.distinct_rows(b.rng.randint(0, 2))
    weak = (b.rng.randrange(b.rows * 4), 1 << b.rng.randrange(COLUMNS))
    # direction and value expected of each read element
    reads = ((0, 0), (0, 1), (1, 0), (1, 1), (0, 0))
    addresses = b.rows * 4
    words = []
    for down, expected in reads:
        for address in (range(addresses - 1, -1, -1) if down else range(addresses)):
            row = address >> 2
            bits = 0
            for column, value in stuck:
                if value != expected:
                    bits |= 1 << column
            if row in dead:
                bits |= b.wide_bits()
            if address == weak[0] and expected:
                bits |= weak[1]
            if bits:
                words.append((row, bits))
    return words


# CYCLES
class Stream:
    def __init__(self, number, kind, words, live, fresh):
        self.number = number
        self.kind = kind
        self.words = words
        self.live = live
        self.fresh = fresh
        self.sparse = False
        self.reset = False


def garbage(rng, row_width):
    return rng.getrandbits(1), rng.getrandbits(row_width), rng.getrandbits(COLUMNS)


def stream_cycles(stream, expected, rng, row_width):
    """Cycle lines of one stream: optional reset, init, gap, words with fillers, checked tail."""
    kind = CLASSES.index(stream.kind)
    live = stream.live.pack(row_width)
    any_fail, ok, solution, mask = expected
    lines = []

    def line(reset=0, init=0, valid=0, raw=None, row=None, bits=None, check=0):
        junk_raw, junk_row, junk_bits = garbage(rng, row_width)
        raw = junk_raw if raw is None else raw
        row = junk_row if row is None else row
        bits = junk_bits if bits is None else bits
        lines.append(
            f"{stream.number:x} {kind:x} {reset:x} {init:x} {int(stream.fresh):x} {live:x} "
            f"{valid:x} {raw:x} {row:x} {bits:x} {check:x} {any_fail:x} {ok:x} {solution:x} {mask:x}")

    def fillers(check=0):
        for _ in range(rng.randint(1, 3)):
            if rng.random() < 0.5:
                line(valid=1, raw=0, check=check)
            else:
                line(check=check)

    if stream.reset:
        line(reset=1)
        line(reset=1)
        line()
    line(init=1)
    for _ in range(INIT_GAP + rng.choice((0, 0, 0, 1, 2, 5))):
        if stream.sparse and rng.random() < 0.3:
            line(valid=1, raw=0)
        else:
            line()
    for row, bits in stream.words:
        if stream.sparse and rng.random() < 0.3:
            fillers()
        line(valid=1, raw=1, row=row, bits=bits)
    for _ in range(rng.randint(1, 3)):
        line(check=1)
    if stream.sparse:
        fillers(check=1)
    return lines


# GENERATION
def build_streams(rng, addr_w, count):
    b = Builder(rng, addr_w)
    total_share = sum(CLASS_SHARE.values())
    plan = []
    for kind, share in CLASS_SHARE.items():
        plan += [kind] * (count * share // total_share)
    plan += ["random"] * (count - len(plan))
    rng.shuffle(plan)
    plan += ["long"] * LONG_STREAMS

    streams = []
    order_turn = 0
    for kind in plan:
        live = RepairSet()
        fresh = True
        words = None
        if kind == "empty":
            words = []
            if rng.random() < 0.5:
                fresh = False
                live = b.live_set(rng.randint(0, 2), rng.randint(0, 2))
        elif kind == "random":
            words = make_random(b)
        elif kind == "wide":
            words = make_wide(b)
        elif kind == "stuck_column":
            words = make_stuck_column(b)
        elif kind == "dead_row":
            words = make_dead_row(b)
        elif kind == "mix":
            words = make_mix(b)
        elif kind == "one_order":
            words = make_one_order(b, order_turn % len(ORDERS))
            order_turn += 1
        elif kind == "one_short":
            if rng.random() < 0.25:
                for _ in range(500):
                    words, live = make_live(b)
                    if spent_short(words, live):
                        fresh = False
                        break
            if fresh:
                live = RepairSet()
                words = make_one_short(b)
        elif kind == "spare_column":
            words = make_spare_column(b)
        elif kind == "live":
            words, live = make_live(b)
            fresh = False
        elif kind == "fresh_over_live":
            words, live = make_live(b)
        elif kind == "long":
            words = make_long(b)
        if words is None:
            sys.exit(f"no {kind} stream found for ADDR_W = {addr_w}")
        stream = Stream(len(streams), kind, words, live, fresh)
        stream.sparse = kind == "empty" or rng.random() < 0.3
        stream.reset = rng.random() < 0.02
        streams.append(stream)
    return streams


def expected_values(stream, row_width, model, problems):
    results, solution = six_orders(stream.words, stream.live, stream.fresh)
    any_fail = int(bool(stream.words))
    ok = int(solution is not None)
    start = RepairSet() if stream.fresh else stream.live
    covered = (start.valid_rows(), start.valid_columns())
    free = (2 - len(covered[0]), 2 - len(covered[1]))

    def problem(text):
        problems.append(f"stream {stream.number} ({stream.kind}): {text}")

    # Brute force
    exists = mb_search.repair_exists(stream.words, *free, *covered)
    if exists != bool(ok):
        problem(f"six orders say ok {ok}, a repair exists {int(exists)}")
    if solution is not None:
        if not mb_search.covers(stream.words, solution.valid_rows(), solution.valid_columns()):
            problem(f"solution {solution.text()} leaves a fail open")
        if any(result is not None and result.size() < solution.size() for result in results):
            problem("a smaller successful analyzer was not chosen")

    # Model
    if model is not None:
        try:
            outcome, model_solution = model_result(model, stream.words, stream.live, stream.fresh)
        except Exception as error:  # noqa: BLE001
            problem(f"model analyzer raised {error!r}")
        else:
            want = (model.OUT_NO_FAIL if not any_fail else model.OUT_REPAIRED if ok
                    else model.OUT_UNREPAIRABLE)
            if outcome != want:
                problem(f"model outcome {outcome}, six orders {want}")
            elif ok and model_solution.pack(row_width) != solution.pack(row_width):
                problem(f"model solution {model_solution.text()}, six orders {solution.text()}")

    # Invalid entries keep the fields they started with, so the whole set is compared.
    if solution is None:
        return any_fail, 0, 0, 0
    return any_fail, 1, solution.pack(row_width), (1 << (2 * row_width + 16)) - 1


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--addr-w", type=int, required=True)
    parser.add_argument("--streams", type=int, default=12000)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    started = time.time()
    row_width = args.addr_w - 2
    rng = random.Random(args.seed * 1000 + args.addr_w)
    model = load_model()
    streams = build_streams(rng, args.addr_w, args.streams)

    os.makedirs(args.out, exist_ok=True)
    problems = []
    tally = {kind: [0, 0, 0] for kind in CLASSES}
    cycles = 0
    words = 0
    with open(os.path.join(args.out, "cycles.txt"), "w") as cycle_file, \
            open(os.path.join(args.out, "streams.txt"), "w") as stream_file:
        for stream in streams:
            expected = expected_values(stream, row_width, model, problems)
            any_fail, ok, solution, _ = expected
            tally[stream.kind][0 if not any_fail else 1 if ok else 2] += 1
            lines = stream_cycles(stream, expected, rng, row_width)
            cycle_file.write("\n".join(lines) + "\n")
            cycles += len(lines)
            words += len(stream.words)
            outcome = "no fail" if not any_fail else "repaired" if ok else "unrepairable"
            result = unpack(solution, row_width).text() if ok else "none"
            stream_file.write(
                f"stream {stream.number} {stream.kind} fresh {int(stream.fresh)} "
                f"live {stream.live.pack(row_width):x} ({stream.live.text()}) "
                f"expected {outcome}, solution {result}\n")
            shown = stream.words if len(stream.words) <= 64 else stream.words[:64]
            stream_file.write("  words " + " ".join(f"{row}:{bits:x}" for row, bits in shown))
            stream_file.write(" ...\n" if len(shown) < len(stream.words) else "\n")

    with open(os.path.join(args.out, "count"), "w") as handle:
        handle.write(f"{len(streams)}\n")
    print(f"mb_bira ADDR_W={args.addr_w}: {len(streams)} streams, {words} fail words, {cycles} cycles, "
          f"model analyzer {'used' if model is not None else 'absent, six orders and brute force only'}")
    for kind in CLASSES:
        no_fail, repaired, unrepairable = tally[kind]
        print(f"  {kind:16s} no fail {no_fail:5d}  repaired {repaired:5d}  unrepairable {unrepairable:5d}")
    print(f"  generated in {time.time() - started:.1f} s")
    for text in problems[:MAX_REPORTS]:
        print("REFERENCE " + text)
    if problems:
        print(f"{len(problems)} streams where the references disagree")
        sys.exit(1)


if __name__ == "__main__":
    main()
