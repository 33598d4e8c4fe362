import itertools
import json
import random
from dataclasses import dataclass, field

# WORD AND COLUMNS
DATA_W = 36
PHYS_W = 38
DATA_MASK = (1 << DATA_W) - 1
PHYS_MASK = (1 << PHYS_W) - 1
COL_LAST = 37

# PROGRAM
ELEMS = 16
ELEM_MASK = (1 << 18) - 1
KIND_END = 0
KIND_MARCH = 1
KIND_PAUSE = 2
PAUSE_MAX = 24
MARCH_C_MINUS = [0x00049, 0x00311, 0x00191, 0x00315, 0x00195, 0x00009] + [0] * 10

MODE_TEST = 0
MODE_REPAIR = 1
MODE_VERIFY = 2
MODE_NAMES = {"test": MODE_TEST, "repair": MODE_REPAIR, "verify": MODE_VERIFY}

BG_SOLID = 0
BG_CHECKER = 1
BG_ROW_STRIPE = 2
BG_COL_STRIPE = 3
BG_NAMES = {"solid": 0, "checker": 1, "row_stripe": 2, "column_stripe": 3}

# PIPELINE
PORT_LAG = 2
DRAIN = 6
PASS_GAP = 2
ABORT_END = 7
RESET_LAG = 3
COUNT_MAX = 0xFFFF
COUNT_LAG = 6  # a read issued in schedule cycle c is counted from c + 6

# ANALYSIS
OUT_NONE = 0
OUT_NO_FAIL = 1
OUT_REPAIRED = 2
OUT_UNREPAIRABLE = 3
ORDERS = ["RRCC", "RCRC", "RCCR", "CRRC", "CRCR", "CCRR"]

# REGISTERS
VERSION = 0x10
MEM_MAX = 8
REG_ID = 0x000
REG_CTRL = 0x004
REG_MODE = 0x008
REG_SELECT = 0x00C
REG_STATUS = 0x010
REG_ERR = 0x014
REG_IRQ_EN = 0x018
REG_IRQ_STATUS = 0x01C
REG_ELEM = 0x040
REG_MEM = 0x100
MEM_STRIDE = 0x40
MEM_OFFSETS = {"MEM_RESULT": 0x00, "MEM_FAILS": 0x04, "MEM_FIRST": 0x08, "MEM_FIRST_BITS0": 0x0C,
               "MEM_FIRST_BITS1": 0x10, "MEM_SOL_ROWS": 0x14, "MEM_SOL_COLS": 0x18,
               "MEM_REPAIR_ROWS": 0x20, "MEM_REPAIR_COLS": 0x24}
GLOBAL_REGS = {"ID": REG_ID, "CTRL": REG_CTRL, "MODE": REG_MODE, "SELECT": REG_SELECT, "STATUS": REG_STATUS,
               "ERR": REG_ERR, "IRQ_EN": REG_IRQ_EN, "IRQ_STATUS": REG_IRQ_STATUS}
MODE_RESET = 0x110
MODE_BITS = 0xF1F

# FAULT KINDS
FAULT_CODES = {"stuck_at": 1, "transition": 2, "coupling_idempotent": 3, "coupling_state": 4,
               "address_decoder": 5, "stuck_column": 6, "dead_row": 7, "retention": 8}
EDGES = {"falling": 0, "rising": 1}

BUILDS = {"full": (4, 11), "reduced": (2, 5)}


class ModelError(Exception):
    """A case the model refuses, or one whose outcome it cannot predict."""


def address_of(reg, memory=0):
    if reg.startswith("ELEM"):
        return REG_ELEM + 4 * int(reg[4:])
    if reg in MEM_OFFSETS:
        return REG_MEM + MEM_STRIDE * memory + MEM_OFFSETS[reg]
    return GLOBAL_REGS[reg]


# ELEMENT TABLE
@dataclass(frozen=True)
class Entry:
    kind: int
    down: bool = False
    ops: tuple = ()  # (write, invert) per operation
    exponent: int = 0
    count: int = 0


def decode_entry(value):
    kind = value & 3
    if kind == KIND_MARCH:
        count = (value >> 3) & 7
        ops = tuple(((value >> (6 + 2 * j)) & 1 == 1, (value >> (7 + 2 * j)) & 1 == 1) for j in range(min(count, 6)))
        return Entry(KIND_MARCH, (value >> 2) & 1 == 1, ops, 0, count)
    if kind == KIND_PAUSE:
        return Entry(KIND_PAUSE, exponent=(value >> 3) & 0x1F)
    return Entry(kind)


def encode_march(text, down=False):
    """'w0 r0 w1' style element, returns the 18-bit entry."""
    ops = text.split()
    if not 1 <= len(ops) <= 6:
        raise ModelError(f"element '{text}' needs one to six operations")
    value = KIND_MARCH | (int(down) << 2) | (len(ops) << 3)
    for j, op in enumerate(ops):
        if op not in ("r0", "r1", "w0", "w1"):
            raise ModelError(f"operation '{op}' unknown")
        value |= (int(op[0] == "w") | int(op[1] == "1") << 1) << (6 + 2 * j)
    return value


def encode_pause(exponent):
    return KIND_PAUSE | (exponent << 3)


def program_entries(table):
    """Entries that run, with their table index, up to the first end entry."""
    entries = []
    for index in range(ELEMS):
        entry = decode_entry(table[index])
        if entry.kind == KIND_END:
            break
        entries.append((index, entry))
    return entries


def program_ok(table):
    entries = program_entries(table)
    for _, entry in entries:
        if entry.kind == 3:
            return False
        if entry.kind == KIND_MARCH and not 1 <= entry.count <= 6:
            return False
        if entry.kind == KIND_PAUSE and entry.exponent > PAUSE_MAX:
            return False
    return any(entry.kind == KIND_MARCH for _, entry in entries)


# BACKGROUNDS AND ADDRESS ORDER
def background_bit(background, row, bit):
    if background == BG_SOLID:
        return 0
    if background == BG_CHECKER:
        return (row ^ bit) & 1
    if background == BG_ROW_STRIPE:
        return row & 1
    return bit & 1


def background_word(background, row, width, invert=False):
    word = 0
    for bit in range(width):
        word |= background_bit(background, row, bit) << bit
    return word ^ ((1 << width) - 1) if invert else word


def order_address(index, addr_w, fast_row):
    if not fast_row:
        return index
    rows = 1 << (addr_w - 2)
    return ((index & (rows - 1)) << 2) | (index >> (addr_w - 2))


def element_addresses(n, addr_w, down, fast_row):
    indices = range(n - 1, -1, -1) if down else range(n)
    return [order_address(j, addr_w, fast_row) for j in indices]


def pass_length(entries, backgrounds, n):
    per_background = 0
    for _, entry in entries:
        per_background += 1 + (len(entry.ops) * n if entry.kind == KIND_MARCH else 1 << entry.exponent)
    return per_background * len(backgrounds)


@dataclass
class Op:
    cycle: int
    write: bool
    invert: bool
    address: int
    background: int
    entry: int
    number: int


def pass_ops(entries, backgrounds, n, addr_w, fast_row, first, stop=None):
    """Operations of one pass from schedule cycle first, none at or after stop."""
    cycle = first
    for background in backgrounds:
        for index, entry in entries:
            cycle += 1
            if entry.kind == KIND_PAUSE:
                cycle += 1 << entry.exponent
                continue
            for address in element_addresses(n, addr_w, entry.down, fast_row):
                for number, (write, invert) in enumerate(entry.ops):
                    if stop is not None and cycle >= stop:
                        return
                    yield Op(cycle, write, invert, address, background, index, number)
                    cycle += 1


def mask_backgrounds(mask):
    return [b for b in range(4) if mask >> b & 1]


# REPAIR SET
@dataclass
class RepairSet:
    rows: list = field(default_factory=lambda: [[False, 0], [False, 0]])
    cols: list = field(default_factory=lambda: [[False, 0], [False, 0]])

    def copy(self):
        return RepairSet([list(r) for r in self.rows], [list(c) for c in self.cols])

    def row_word(self, addr_w):
        width = (1 << (addr_w - 2)) - 1
        return ((self.rows[0][1] & width) | int(self.rows[0][0]) << 15
                | (self.rows[1][1] & width) << 16 | int(self.rows[1][0]) << 31)

    def col_word(self):
        return ((self.cols[0][1] & 0x3F) | int(self.cols[0][0]) << 7
                | (self.cols[1][1] & 0x3F) << 8 | int(self.cols[1][0]) << 15)

    @classmethod
    def from_words(cls, rows_word, cols_word, addr_w):
        width = (1 << (addr_w - 2)) - 1
        return cls([[rows_word >> 15 & 1 == 1, rows_word & width], [rows_word >> 31 & 1 == 1, rows_word >> 16 & width]],
                   [[cols_word >> 7 & 1 == 1, cols_word & 0x3F], [cols_word >> 15 & 1 == 1, cols_word >> 8 & 0x3F]])

    @classmethod
    def of(cls, rows=(), cols=()):
        rows, cols = list(rows), list(cols)
        if len(rows) > 2 or len(cols) > 2:
            raise ModelError("a repair set holds two rows and two columns")
        made = cls()
        for slot, row in enumerate(rows):
            made.rows[slot] = [True, row]
        for slot, col in enumerate(cols):
            made.cols[slot] = [True, col]
        return made

    def valid_rows(self):
        return [row for valid, row in self.rows if valid]

    def valid_cols(self):
        return [col for valid, col in self.cols if valid]

    def size(self):
        return len(self.valid_rows()) + len(self.valid_cols())

    def skip(self):
        return sorted(set(self.valid_cols()))

    def row_entry(self, row):
        for slot, (valid, value) in enumerate(self.rows):
            if valid and value == row:
                return slot
        return None

    def covers(self, fail_words):
        rows, cols = set(self.valid_rows()), set(self.valid_cols())
        col_mask = sum(1 << c for c in cols)
        return all(row in rows or bits & ~col_mask == 0 for row, bits in fail_words)

    def __eq__(self, other):
        return (isinstance(other, RepairSet) and [list(r) for r in self.rows] == [list(r) for r in other.rows]
                and [list(c) for c in self.cols] == [list(c) for c in other.cols])


def column_map(skip):
    """Physical column of each logical bit for a skip set."""
    return [p for p in range(PHYS_W) if p not in skip][:DATA_W]


def shift_word(data, skip):
    word = 0
    for bit, column in enumerate(column_map(skip)):
        word |= (data >> bit & 1) << column
    return word


def unshift_word(word, skip):
    data = 0
    for bit, column in enumerate(column_map(skip)):
        data |= (word >> column & 1) << bit
    return data


# REDUNDANCY ANALYSIS
@dataclass
class AnalyzerState:
    order: str
    repair: RepairSet
    left: list
    failed: bool = False


def analyzer_start(number, live, fresh):
    # Invalid entries keep the field values of the live set, as the register holds them.
    start = RepairSet() if fresh or live is None else live.copy()
    left = list(ORDERS[number])
    for letter, spent in (("R", sum(v for v, _ in start.rows)), ("C", sum(v for v, _ in start.cols))):
        for _ in range(spent):
            left.remove(letter)
    return AnalyzerState(ORDERS[number], start, left)


def analyzer_take(state, row, bits):
    if state.failed:
        return
    repair = state.repair
    if row in repair.valid_rows():
        return
    uncovered = [c for c in range(PHYS_W) if bits >> c & 1 and c not in repair.valid_cols()]
    if not uncovered:
        return
    if not state.left:
        state.failed = True
        return
    if state.left[0] == "R":
        slot = next(s for s in range(2) if not repair.rows[s][0])
        repair.rows[slot] = [True, row]
        state.left.pop(0)
        return
    if len(uncovered) > len(state.left) or any(letter != "C" for letter in state.left[:len(uncovered)]):
        state.failed = True
        return
    for column in uncovered:
        slot = next(s for s in range(2) if not repair.cols[s][0])
        repair.cols[slot] = [True, column]
        state.left.pop(0)


def analyze(fail_words, live_set=None, fresh=False):
    """Six-order analysis of a raw pass's fail words [(row, bits)].

    Returns (outcome, solution, states): outcome OUT_NO_FAIL, OUT_REPAIRED or OUT_UNREPAIRABLE,
    solution the chosen RepairSet (None when unrepairable), states the six AnalyzerState."""
    states = [analyzer_start(number, live_set, fresh) for number in range(len(ORDERS))]
    for row, bits in fail_words:
        for state in states:
            analyzer_take(state, row, bits)
    good = [state for state in states if not state.failed]
    if not good:
        return OUT_UNREPAIRABLE, None, states
    best = min(good, key=lambda state: state.repair.size())
    outcome = OUT_REPAIRED if fail_words else OUT_NO_FAIL
    return outcome, best.repair.copy(), states


def _row_unions(fail_words, live_set):
    live_rows = set(live_set.valid_rows()) if live_set else set()
    live_mask = sum(1 << c for c in live_set.valid_cols()) if live_set else 0
    unions = {}
    for row, bits in fail_words:
        bits &= ~live_mask
        if row in live_rows or not bits:
            continue
        unions[row] = unions.get(row, 0) | bits
    return unions


def _spare_budget(live_set):
    if live_set is None:
        return 2, 2
    return 2 - len(live_set.valid_rows()), 2 - len(live_set.valid_cols())


def repair_exists(fail_words, live_set=None):
    """Brute force: some choice of up to two rows and two columns, with the live set's spares
    spent, covers every failing bit. Every column subset of 0..37 is tried, and for each the
    rows left over must fit the free row spares."""
    unions = _row_unions(fail_words, live_set)
    rows_free, cols_free = _spare_budget(live_set)
    for size in range(cols_free + 1):
        for columns in itertools.combinations(range(PHYS_W), size):
            mask = sum(1 << c for c in columns)
            if sum(1 for bits in unions.values() if bits & ~mask) <= rows_free:
                return True
    return False


def repair_exists_literal(fail_words, live_set=None):
    """Every row subset of the failing rows and every column subset, for short streams."""
    unions = _row_unions(fail_words, live_set)
    rows_free, cols_free = _spare_budget(live_set)
    rows = sorted(unions)
    for row_size in range(rows_free + 1):
        for chosen_rows in itertools.combinations(rows, row_size):
            for col_size in range(cols_free + 1):
                for columns in itertools.combinations(range(PHYS_W), col_size):
                    mask = sum(1 << c for c in columns)
                    if all(row in chosen_rows or not bits & ~mask for row, bits in unions.items()):
                        return True
    return False


def fewest_spares(fail_words, live_set=None):
    """Smallest number of added spares that repairs the stream, None when none does."""
    unions = _row_unions(fail_words, live_set)
    rows_free, cols_free = _spare_budget(live_set)
    best = None
    for size in range(cols_free + 1):
        for columns in itertools.combinations(range(PHYS_W), size):
            mask = sum(1 << c for c in columns)
            need = sum(1 for bits in unions.values() if bits & ~mask)
            if need <= rows_free and (best is None or size + need < best):
                best = size + need
    return best


# FAULTY STORAGE
@dataclass
class Fault:
    kind: str
    a: int = 0
    b: int = 0
    a2: int = 0
    b2: int = 0
    p: int = 0
    v: int = 0
    t: int = 0

    @classmethod
    def from_json(cls, item):
        kind = item["kind"]
        if kind not in FAULT_CODES:
            raise ModelError(f"fault kind '{kind}' unknown")
        fault = cls(kind)
        if kind in ("stuck_at", "transition", "retention"):
            fault.a, fault.b = item["a"], item["b"]
        if kind in ("coupling_idempotent", "coupling_state"):
            fault.a, fault.b, fault.a2, fault.b2 = item["a1"], item["b1"], item["a2"], item["b2"]
        if kind == "address_decoder":
            fault.a, fault.a2 = item["a"], item["a2"]
        if kind == "stuck_column":
            fault.b = item["b"]
        if kind == "dead_row":
            fault.a = item["r"]
        if kind in ("transition", "coupling_idempotent"):
            fault.p = EDGES[item["edge"]]
        if kind == "coupling_state":
            fault.p = item["s"]
        if kind in ("stuck_at", "coupling_idempotent", "coupling_state", "stuck_column", "retention"):
            fault.v = item["v"]
        if kind == "retention":
            fault.t = item["t"]
        return fault

    def code(self):
        return FAULT_CODES[self.kind]


def set_bit(word, bit, value):
    return word | 1 << bit if value else word & ~(1 << bit)


class Storage:
    """One memory's 39-bit storage behind the wrapper pins, with faults."""

    def __init__(self, words, faults):
        self.words = list(words)
        self.written = [0] * len(words)
        self.faults = faults
        self.decoder = [f for f in faults if f.kind == "address_decoder"]
        self.dead_rows = {f.a for f in faults if f.kind == "dead_row"}
        self.write_faults = [f for f in faults if f.kind in ("stuck_at", "transition")]
        self.couplings = [f for f in faults if f.kind == "coupling_idempotent"]
        self.read_faults = [f for f in faults if f.kind in ("stuck_at", "stuck_column", "dead_row",
                                                              "retention", "coupling_state")]

    def target(self, address):
        for fault in self.decoder:
            if address == fault.a:
                address = fault.a2
        return address

    def write(self, cycle, address, data):
        address = self.target(address)
        if address >> 2 in self.dead_rows:
            return
        old = self.words[address]
        new = data
        for fault in self.write_faults:
            if fault.a != address:
                continue
            if fault.kind == "stuck_at":
                new = set_bit(new, fault.b, old >> fault.b & 1)
            elif fault.p == 1 and not old >> fault.b & 1 and new >> fault.b & 1:
                new = set_bit(new, fault.b, 0)
            elif fault.p == 0 and old >> fault.b & 1 and not new >> fault.b & 1:
                new = set_bit(new, fault.b, 1)
        self.words[address] = new
        self.written[address] = cycle
        for fault in self.couplings:
            if fault.a != address:
                continue
            before, after = old >> fault.b & 1, new >> fault.b & 1
            if before != after and after == fault.p:
                self.words[fault.a2] = set_bit(self.words[fault.a2], fault.b2, fault.v)

    def read(self, cycle, address):
        address = self.target(address)
        word = self.words[address]
        for fault in self.read_faults:
            kind = fault.kind
            if kind == "stuck_at":
                if fault.a == address:
                    word = set_bit(word, fault.b, fault.v)
            elif kind == "stuck_column":
                word = set_bit(word, fault.b, fault.v)
            elif kind == "dead_row":
                if address >> 2 == fault.a:
                    word = 0
            elif kind == "retention":
                if fault.a == address and cycle - self.written[address] > fault.t:
                    word = set_bit(word, fault.b, fault.v)
            elif fault.a2 == address and (self.words[fault.a] >> fault.b & 1) == fault.p:
                word = set_bit(word, fault.b2, fault.v)
        return word


class Memory:
    """Storage, spare rows and the repair decode of one memory, with its pin trace."""

    def __init__(self, words, faults):
        self.storage = Storage(words, faults)
        self.spare = [[0] * 4 for _ in range(2)]
        self.spare_written = [[False] * 4 for _ in range(2)]
        self.trace = []

    def raw(self, cycle, write, address, data=0):
        if write:
            word = data & PHYS_MASK
            self.trace.append((cycle, 1, address, word))
            self.storage.write(cycle, address, word)
            return None
        self.trace.append((cycle, 0, address, 0))
        return self.storage.read(cycle, address) & PHYS_MASK

    def repaired(self, cycle, write, address, repair, data=0, loose=False, needed=True):
        skip = repair.skip()
        slot = repair.row_entry(address >> 2)
        if write:
            word = shift_word(data & DATA_MASK, skip)
            self.trace.append((cycle, 1, address, word, loose))
            self.storage.write(cycle, address, word)
            if slot is not None:
                # The design may write through the reset solution and leave the spare word as it
                # was, so a later read of it has no defined value.
                self.spare[slot][address & 3] = data & DATA_MASK
                self.spare_written[slot][address & 3] = not loose
            return None
        # A spare-row hit still reads the storage, and the spare word is returned.
        self.trace.append((cycle, 0, address, 0))
        word = self.storage.read(cycle, address)
        if slot is None:
            return unshift_word(word, skip)
        if not needed:
            return 0
        if not self.spare_written[slot][address & 3]:
            raise ModelError(f"read of spare row {slot} word {address & 3} in cycle {cycle} with no defined value")
        return self.spare[slot][address & 3]


# RUN RESULTS
@dataclass
class MemoryResult:
    fails_raw: int = 0
    fails_verify: int = 0
    first: tuple = None  # (pass, background, entry, op, address, bits)
    outcome: int = OUT_NONE
    solution: RepairSet = None
    compared: bool = False
    clean: bool = True
    good: bool = False
    raw_words: list = field(default_factory=list)
    fail_cycles: list = field(default_factory=list)  # (cycle counted from, verify) of each fail
    first_cycle: int = None
    passes: list = field(default_factory=list)  # (first cycle, first read counted or None)
    staged_cycle: int = None

    def shown_at(self, cycle):
        """Results as they read in a cycle of the run, before its end writes the verdict."""
        shown = MemoryResult()
        for when, verify in self.fail_cycles:
            if when > cycle:
                break
            if verify:
                shown.fails_verify = min(shown.fails_verify + 1, COUNT_MAX)
            else:
                shown.fails_raw = min(shown.fails_raw + 1, COUNT_MAX)
        if self.first_cycle is not None and self.first_cycle <= cycle:
            shown.first = self.first
        if self.staged_cycle is not None and self.staged_cycle <= cycle:
            shown.outcome, shown.solution = self.outcome, self.solution
        for first, counted in self.passes:
            if first <= cycle:
                shown.compared = counted is not None and counted <= cycle
        return shown

    def registers(self, addr_w):
        regs = {name: 0 for name in MEM_OFFSETS}
        regs["MEM_RESULT"] = self.outcome | int(self.good) << 2 | int(self.compared) << 3
        regs["MEM_FAILS"] = self.fails_raw | self.fails_verify << 16
        if self.first:
            verify, background, entry, number, address, bits = self.first
            regs["MEM_FIRST"] = (address | number << 16 | entry << 20 | background << 24 | verify << 28 | 1 << 31)
            regs["MEM_FIRST_BITS0"] = bits & 0xFFFFFFFF
            regs["MEM_FIRST_BITS1"] = bits >> 32 & 0x3F
        if self.solution is not None and self.outcome in (OUT_NO_FAIL, OUT_REPAIRED):
            regs["MEM_SOL_ROWS"] = self.solution.row_word(addr_w)
            regs["MEM_SOL_COLS"] = self.solution.col_word()
        return regs


@dataclass
class RunConfig:
    mode: int
    select: int
    backgrounds: list
    fast_row: bool
    fresh: bool
    builtin: bool
    table: list
    power_on: bool = False

    def flags(self):
        mask = sum(1 << b for b in self.backgrounds)
        return (self.mode | int(self.fast_row) << 2 | int(self.fresh) << 3 | int(self.builtin) << 4
                | mask << 8 | int(self.power_on) << 16)


@dataclass
class Run:
    config: RunConfig
    start: int
    end: int = 0
    natural_end: int = 0
    raw_end: int = 0
    verify_first: int = 0
    completed: bool = False
    aborted: bool = False
    passed: bool = False
    stop: int = None  # first schedule cycle with no operation
    counted_before: int = None  # fail words taken at the end of a cycle below this count
    reset_cut: int = None  # first cycle of a functional reset
    abort_at: int = None  # cycle A of a CTRL abort or of a register reset alone
    register_cut: bool = False
    register_first: int = None  # first cycle of a register reset alone that cut the run
    stage_limit: int = None  # last cycle in which the raw pass may still end and stage
    ops: int = 0
    results: dict = field(default_factory=dict)
    analyses: dict = field(default_factory=dict)
    dropped: bool = False
    busy_last: int = 0
    live_after: list = None
    entries: list = None
    length: int = 0


# BLOCK MODEL
class Block:
    """Register domain, sequencer and memories of gd_mbist on an absolute cycle timeline."""

    def __init__(self, nmem, addr_w, fills, faults):
        self.nmem = nmem
        self.addr_w = addr_w
        self.n = 1 << addr_w
        self.memories = [Memory(fills[k], faults.get(k, [])) for k in range(nmem)]
        self.live = [RepairSet() for _ in range(nmem)]
        self.staged = [None] * nmem
        self.reset_registers()
        self.power_on_flag = True  # case cycle 0 follows the power-up reset of both domains
        self.auto = 0
        self.runs = []
        self.run = None
        self.events = []
        self.order = 0
        self.cuts = []  # (cycle, kind) of aborts and resets the case has placed
        self.fn_reset = []  # (first, last) cycles in reset
        self.reg_reset = []
        self.pulses = []  # (first, last, functional, register) in reset
        self.lost_starts = []  # starts whose S + 1 fell in a register reset alone
        self.pin_events = {}
        self.irq_values = [(0, 0)]
        self.read_data_due = []  # cycles in which served reads return their data

    def reset_registers(self):
        self.mode = MODE_RESET
        self.select = 0
        self.irq_en = 0
        self.elems = [0] * ELEMS
        self.err = 0
        self.started = False
        self.done = False
        self.passed = False
        self.aborted = False
        self.auto_run = False
        self.results = [MemoryResult() for _ in range(self.nmem)]

    # TIMELINE
    def schedule(self, cycle, action, name="", early=False):
        # An early event belongs to the end of the cycle before, so it goes ahead of the others.
        self.order += 1
        self.events.append((cycle, 0 if early else 1, self.order, action, name))

    def advance(self, cycle):
        while True:
            due = [event for event in self.events if event[0] <= cycle]
            if not due:
                return
            event = min(due, key=lambda e: (e[0], e[1], e[2]))
            self.events.remove(event)
            event[3]()

    def settle(self):
        """Runs the events up to the end of the active run and of any power-on run still to start."""
        while True:
            if self.run is not None:
                self.advance(self.run.end + 1)
            elif self.auto and any(event[4] == "power_on" for event in self.events):
                self.advance(min(event[0] for event in self.events if event[4] == "power_on"))
            else:
                return

    def pin(self, cycle, name, value):
        self.pin_events.setdefault(cycle, []).append((name, value))

    def record_irq(self, cycle):
        self.irq_values.append((cycle, self.irq_status()))

    def in_fn_reset(self, cycle):
        return any(first <= cycle <= last for first, last in self.fn_reset)

    def in_reg_reset(self, cycle):
        return any(first <= cycle <= last for first, last in self.reg_reset)

    def active(self, cycle):
        return self.run is not None and self.run.start + 1 <= cycle <= self.run.end

    def drain_cut(self, cycle):
        """Cycle R of a functional reset that ends the drain of a run a register reset has cut."""
        run = self.run
        return (self.active(cycle) and run.register_cut and run.reset_cut is not None
                and cycle >= run.reset_cut)

    def owned(self, cycle, memory):
        run = self.run
        return (run is not None and run.config.select >> memory & 1 == 1
                and run.start + 2 <= cycle <= run.busy_last)

    # APB
    def apb_write(self, cycle, address, data, strobe=0xF):
        """Transfer with its access phase in cycle, returns pslverr."""
        self.advance(cycle)
        if self.in_reg_reset(cycle):
            return 1
        address &= 0xFFC
        lanes = sum(0xFF << 8 * i for i in range(4) if strobe >> i & 1)

        def merged(old):
            return (old & ~lanes | data & lanes) & 0xFFFFFFFF

        active = self.active(cycle)
        if address == REG_CTRL:
            value = data & lanes & 3
            if value & 1:
                power_on_now = self.run is not None and self.run.start == cycle
                if active or value & 2 or self.in_fn_reset(cycle) or self.power_on_due(cycle) or power_on_now:
                    return 1
                self.software_start(cycle)
            elif value & 2:
                self.abort(cycle)
            return 0
        if address in (REG_MODE, REG_SELECT) or REG_ELEM <= address < REG_ELEM + 4 * ELEMS:
            self.refuse_in_drain_cut(cycle)
            if active:
                return 1
            if address == REG_MODE:
                self.mode = merged(self.mode) & MODE_BITS
            elif address == REG_SELECT:
                self.select = merged(self.select) & ((1 << self.nmem) - 1)
            else:
                index = (address - REG_ELEM) // 4
                self.elems[index] = merged(self.elems[index]) & ELEM_MASK
            return 0
        if address == REG_ERR:
            self.err &= ~(data & lanes)
            self.record_irq(cycle + 1)
            return 0
        if address == REG_IRQ_EN:
            self.irq_en = merged(self.irq_en) & 7
            self.record_irq(cycle + 1)
            return 0
        if address in (REG_ID, REG_STATUS, REG_IRQ_STATUS):
            return 0
        if REG_MEM <= address < REG_MEM + MEM_MAX * MEM_STRIDE:
            memory, offset = divmod(address - REG_MEM, MEM_STRIDE)
            if offset not in MEM_OFFSETS.values():
                return 1
            if memory >= self.nmem or offset not in (0x20, 0x24):
                return 0
            self.refuse_in_drain_cut(cycle)
            if active:
                return 1
            live = self.live[memory]
            rows, cols = live.row_word(self.addr_w), live.col_word()
            if offset == 0x20:
                rows = merged(rows)
            else:
                cols = merged(cols)
                candidate = RepairSet.from_words(rows, cols, self.addr_w)
                valid = candidate.valid_cols()
                if any(c > COL_LAST for c in valid) or (len(valid) == 2 and valid[0] == valid[1]):
                    return 1
            self.live[memory] = RepairSet.from_words(rows, cols, self.addr_w)
            return 0
        return 1

    def refuse_in_drain_cut(self, cycle):
        # STATUS reads not busy in that cycle, but the spec does not say whether the run still
        # refuses configuration writes there.
        if self.drain_cut(cycle):
            raise ModelError(f"configuration write in cycle {cycle}, the first cycle of a functional reset "
                             "in the drain of a register reset")

    def apb_read(self, cycle, address):
        """Transfer with its access phase in cycle, returns (prdata, pslverr)."""
        self.advance(cycle)
        if self.in_reg_reset(cycle):
            return 0, 1
        address &= 0xFFC
        simple = {REG_ID: VERSION | self.nmem << 8 | self.addr_w << 16, REG_CTRL: 0, REG_MODE: self.mode,
                  REG_SELECT: self.select, REG_ERR: self.err, REG_IRQ_EN: self.irq_en}
        if address in simple:
            return simple[address], 0
        if address == REG_STATUS:
            return self.status(cycle), 0
        if address == REG_IRQ_STATUS:
            return self.irq_status(), 0
        if REG_ELEM <= address < REG_ELEM + 4 * ELEMS:
            return self.elems[(address - REG_ELEM) // 4], 0
        if REG_MEM <= address < REG_MEM + MEM_MAX * MEM_STRIDE:
            memory, offset = divmod(address - REG_MEM, MEM_STRIDE)
            names = {value: name for name, value in MEM_OFFSETS.items()}
            if offset not in names:
                return 0, 1
            if memory >= self.nmem:
                return 0, 0
            if offset == 0x20:
                return self.live[memory].row_word(self.addr_w), 0
            if offset == 0x24:
                return self.live[memory].col_word(), 0
            return self.result_at(cycle, memory).registers(self.addr_w)[names[offset]], 0
        return 0, 1

    def result_at(self, cycle, memory):
        # A register reset in the run clears the results, and the run writes none after it.
        run = self.run
        if run is None or cycle < run.start + 2 or memory not in run.results:
            return self.results[memory]
        if any(run.start + 2 <= first <= cycle for first, _ in self.reg_reset):
            return self.results[memory]
        return run.results[memory].shown_at(cycle)

    def status(self, cycle):
        # Bit 7 is 1 from S + 2 in a verify run, and in a repair run whose raw pass ended by the
        # abort's cycle A from E + 1 of the raw pass, to the run's end. A functional reset clears
        # it in its first cycle, and one in the drain of a register reset clears busy there as well.
        active = self.active(cycle) and not self.drain_cut(cycle)
        run = self.run
        verify = False
        if active and run.config.mode == MODE_VERIFY:
            verify = cycle >= run.start + 2
        elif active and run.config.mode == MODE_REPAIR:
            verify = cycle > run.raw_end
            if run.abort_at is not None:
                verify = verify and run.raw_end <= run.abort_at
        if active and run.reset_cut is not None and cycle >= run.reset_cut:
            verify = False
        return (int(active) | int(self.started) << 1 | int(self.done) << 2 | int(self.passed) << 3
                | int(self.aborted) << 4 | int(self.power_on_flag) << 5 | int(self.auto_run) << 6 | int(verify) << 7)

    def irq_status(self):
        drop = self.err >> 8 & 0xFF != 0
        return (int(self.done and self.irq_en & 1 == 1) | int(self.err & 1 == 1 and self.irq_en >> 1 & 1 == 1) << 1
                | int(drop and self.irq_en >> 2 & 1 == 1) << 2)

    def carry_drop(self, memory, cycle):
        # The drop reaches the register domain in t + 1 and is lost in a reset of either domain.
        if not self.in_fn_reset(cycle) and not self.in_reg_reset(cycle):
            self.schedule(cycle + 1, lambda: self.set_err(8 + memory, cycle + 1))

    def set_err(self, bit, cycle):
        if self.in_reg_reset(cycle):
            return
        self.err |= 1 << bit
        self.record_irq(cycle)

    # FUNCTIONAL PORT
    def fn_access(self, cycle, memory, write, address, data=0):
        """Access in cycle, returns the fn_rdata due in cycle + 2 (None for a write)."""
        self.advance(cycle)
        if self.in_fn_reset(cycle):
            return None if write else 0
        if self.owned(cycle, memory):
            # The drop bit is readable in t + 2. A drop in the end cycle E sets it but does not
            # fail the run, because the run's result is recorded at the end of E.
            if cycle < self.run.end:
                self.run.dropped = True
            self.schedule(cycle + 1, lambda: self.carry_drop(memory, cycle + 1))
            return None if write else 0
        # A read served in cycle t still reaches the storage, but its data is lost when the output
        # register is in reset in t + 2.
        due_in_reset = not write and self.in_fn_reset(cycle + PORT_LAG)
        value = self.memories[memory].repaired(cycle, write, address, self.live[memory], data,
                                               needed=not due_in_reset)
        if due_in_reset:
            return 0
        if not write:
            self.read_data_due.append(cycle + PORT_LAG)
        return value

    # RUNS
    def power_on_due(self, cycle):
        # A run that has ended is held until its finish event in E + 1, which tries again, so a
        # reset's release in that cycle cannot start a second run.
        return (self.power_on_flag and self.auto == 1 and not self.in_fn_reset(cycle)
                and not self.in_reg_reset(cycle) and self.run is None)

    def try_power_on(self, cycle):
        if self.power_on_due(cycle):
            config = RunConfig(MODE_REPAIR, (1 << self.nmem) - 1, [0, 1, 2, 3], False, True, True,
                               list(MARCH_C_MINUS), True)
            self.begin(cycle, config)

    def software_start(self, cycle):
        mode = self.mode & 3
        builtin = self.mode >> 4 & 1 == 1
        table = list(MARCH_C_MINUS) if builtin else list(self.elems)
        backgrounds = mask_backgrounds(self.mode >> 8 & 0xF)
        if mode == 3 or not self.select or not backgrounds or not program_ok(table):
            self.schedule(cycle + 1, lambda: self.set_err(0, cycle + 1))
            return
        config = RunConfig(mode, self.select, backgrounds, self.mode >> 2 & 1 == 1, self.mode >> 3 & 1 == 1,
                           builtin, table)
        self.begin(cycle, config)

    def begin(self, start, config):
        # A register reset alone from S + 1 takes the start with it. The power-on flag is kept, so
        # the power-on start is taken again after the reset.
        if self.in_reg_reset(start + 1) and not self.in_fn_reset(start + 1):
            self.lost_starts.append(start)
            return
        run = Run(config, start)
        run.entries = program_entries(config.table)
        run.length = pass_length(run.entries, config.backgrounds, self.n)
        end = start + 2 + run.length - 1 + DRAIN
        if config.mode == MODE_REPAIR:
            run.raw_end = end
            run.verify_first = end + PASS_GAP
            end = run.verify_first + run.length - 1 + DRAIN
        run.natural_end = run.end = run.busy_last = end
        self.place_cut(run)
        self.run = run
        self.runs.append(run)

        def started():
            # A reset of both domains from S + 1 also resets what the start would write.
            if self.in_reg_reset(start + 1):
                return
            self.started = True
            self.done = self.passed = self.aborted = False
            self.auto_run = config.power_on
            self.record_irq(start + 1)

        self.schedule(start + 1, started)
        self.pin(start + 1, "done", 0)
        self.pin(start + 1, "pass", 0)
        if run.busy_last >= start + 2:
            self.pin(start + 2, "busy", config.select)
            self.pin(run.busy_last + 1, "busy", 0)
        self.schedule(start + 2, self.clear_results)
        self.schedule(start + 2, lambda: self.execute(run))
        self.schedule(run.end + 1, lambda: self.finish(run), early=True)

    def place_cut(self, run):
        """Applies the first abort or reset the case has placed inside the run, and the resets that
        meet the run while it drains."""
        for cycle, kind in sorted(self.cuts):
            if kind == "abort" and self.in_reg_reset(cycle):
                continue
            if run.abort_at is not None:
                # A functional reset from cycle A on ends the run, also in the drain.
                if kind in ("fn", "both") and run.abort_at <= cycle <= run.end:
                    self.end_at_reset(run, cycle, kind)
                    return
                if kind == "reg" and run.abort_at < cycle <= run.end and run.register_first is None:
                    # A register reset in the drain of a CTRL abort resets what the end would write.
                    run.register_cut = True
                    run.register_first = cycle
                continue
            if kind == "reg" and cycle == run.natural_end:
                # The outcomes are reset before the end of E would write the staged sets.
                run.aborted = run.register_cut = True
                run.register_first = cycle
                return
            if kind in ("abort", "reg"):
                abort = cycle if kind == "abort" else cycle - 1
                if run.start + 1 <= abort and abort + 1 < run.natural_end:
                    run.abort_at = abort
                    run.stop = abort + 2
                    run.stage_limit = abort + 1
                    run.end = run.busy_last = abort + ABORT_END
                    run.aborted = True
                    if kind == "reg":
                        run.register_cut = True
                        run.register_first = cycle
            elif run.start + 1 <= cycle <= run.natural_end:
                self.end_at_reset(run, cycle, kind)
                return

    @staticmethod
    def end_at_reset(run, cycle, kind):
        # A functional reset ends the run in its first cycle, also in the drain of an abort.
        run.reset_cut = run.counted_before = cycle
        run.stop = cycle if run.stop is None else min(run.stop, cycle)
        run.stage_limit = cycle - 1 if run.stage_limit is None else min(run.stage_limit, cycle - 1)
        run.end = cycle
        run.busy_last = cycle - 1
        if kind == "both":
            run.register_cut = True

    def abort(self, cycle):
        run = self.run
        if not self.active(cycle):
            return
        if run.register_first is not None and run.register_first <= cycle:
            return
        if run.abort_at is not None and run.abort_at < cycle:
            return
        if cycle + 1 < run.natural_end and run.abort_at != cycle:
            raise ModelError(f"abort in cycle {cycle} was not placed before the run")
        # The flag is cleared at the end of A also when the run ends by A + 1.
        if run.config.power_on:
            self.power_on_flag = False

    def clear_results(self):
        self.results = [MemoryResult() for _ in range(self.nmem)]

    def execute(self, run):
        if run.end < run.start + 2:
            return
        config = run.config
        selected = [k for k in range(self.nmem) if config.select >> k & 1]
        run.results = {k: MemoryResult() for k in selected}

        def issued(first):
            return run.stop is None or first < run.stop

        if config.mode == MODE_REPAIR:
            passes = [(False, run.start + 2), (True, run.verify_first)]
        else:
            passes = [(config.mode == MODE_VERIFY, run.start + 2)]
        for verify, first in passes:
            if verify and config.mode == MODE_REPAIR:
                if run.stage_limit is not None and run.raw_end > run.stage_limit:
                    break
                for k in selected:
                    self.stage(run, k)
                # An abort in the raw pass's end cycle leaves the verify pass no operation, but the
                # pass still begins and clears the compared flag from P + 1.
                if not self.verify_begins(run, first):
                    break
            elif not issued(first):
                break
            ops = list(pass_ops(run.entries, config.backgrounds, self.n, self.addr_w, config.fast_row, first,
                                run.stop))
            run.ops += len(ops)
            for k in selected:
                through = None
                if verify:
                    through = self.live[k] if config.mode == MODE_VERIFY else self.staged[k]
                self.run_pass(run, self.memories[k], run.results[k], ops, verify, through, first)

    @staticmethod
    def verify_begins(run, first):
        """A repair run goes on to its verify pass when its raw pass ended by the abort's cycle A and
        no functional reset has begun by the verify pass's first cycle P."""
        if run.abort_at is not None and run.raw_end > run.abort_at:
            return False
        return run.reset_cut is None or run.reset_cut > first

    def stage(self, run, k):
        result = run.results[k]
        live = self.live[k]
        outcome, solution, states = analyze(result.raw_words, live, run.config.fresh)
        result.outcome = outcome
        result.solution = solution
        result.staged_cycle = run.raw_end + 1
        run.analyses[k] = (list(result.raw_words), live.copy(), run.config.fresh, outcome, solution, states)
        self.staged[k] = solution if outcome in (OUT_NO_FAIL, OUT_REPAIRED) else live.copy()

    def run_pass(self, run, memory, result, ops, verify, through, first):
        # Writes still in flight when a register reset alone begins may go through the reset
        # solution, so their data is marked as either in the trace.
        loose_from = run.register_first if verify and run.register_first is not None else None
        width = DATA_W if verify else PHYS_W
        # The raw pass's compared flag still reads in the verify pass's first cycle P.
        cleared = first + 1 if verify and run.config.mode == MODE_REPAIR else first
        result.compared = False
        result.clean = True
        result.passes.append((cleared, None))
        cache = {}
        for op in ops:
            pin_cycle = op.cycle + PORT_LAG
            if run.reset_cut is not None and pin_cycle >= run.reset_cut:
                break
            row = op.address >> 2
            key = (op.background, row & 1, op.invert)
            expected = cache.get(key)
            if expected is None:
                expected = cache[key] = background_word(op.background, row, width, op.invert)
            if op.write:
                if verify:
                    loose = loose_from is not None and pin_cycle >= loose_from
                    memory.repaired(pin_cycle, True, op.address, through, expected, loose)
                else:
                    memory.raw(pin_cycle, True, op.address, expected)
                continue
            if verify:
                seen = memory.repaired(pin_cycle, False, op.address, through)
            else:
                seen = memory.raw(pin_cycle, False, op.address)
            counted = op.cycle + COUNT_LAG
            if run.counted_before is not None and counted > run.counted_before:
                continue
            if not result.compared:
                result.passes[-1] = (cleared, counted)
            result.compared = True
            bits = seen ^ expected
            if not bits:
                continue
            result.clean = False
            result.fail_cycles.append((counted, verify))
            if verify:
                result.fails_verify = min(result.fails_verify + 1, COUNT_MAX)
            else:
                result.fails_raw = min(result.fails_raw + 1, COUNT_MAX)
                result.raw_words.append((row, bits))
            if result.first is None:
                result.first = (int(verify), op.background, op.entry, op.number, op.address, bits)
                result.first_cycle = counted

    def finish(self, run):
        config = run.config
        run.completed = not run.aborted and run.reset_cut is None
        run.aborted = not run.completed
        for result in run.results.values():
            result.good = run.completed and result.compared and result.clean
        selected = [k for k in range(self.nmem) if config.select >> k & 1]
        run.passed = (run.completed and not run.dropped
                      and all(k in run.results and run.results[k].good for k in selected))
        if run.completed and config.mode == MODE_REPAIR:
            for k in selected:
                if run.results[k].outcome in (OUT_NO_FAIL, OUT_REPAIRED):
                    self.live[k] = run.results[k].solution.copy()
        run.live_after = [live.copy() for live in self.live]
        if run.completed and config.power_on:
            self.power_on_flag = False
        # A run cut by a register reset writes no result and leaves done low, also when a
        # functional reset ends its drain. The register domain records nothing at the end of a
        # cycle in reset, and a register reset from E + 1 clears what the end wrote.
        recorded = (not run.register_cut and not self.in_reg_reset(run.end)
                    and not self.in_reg_reset(run.end + 1))
        if recorded:
            for k, result in run.results.items():
                self.results[k] = result
            self.done = True
            self.passed = run.passed
            self.aborted = not run.completed
            self.record_irq(run.end + 1)
            self.pin(run.end + 1, "done", 1)
            self.pin(run.end + 1, "pass", int(run.passed))
        self.run = None
        self.try_power_on(run.end + 1)

    # RESET PINS
    def reset_pulse(self, fall, length, functional, register):
        # Pins change right after the edge that begins cycle fall, so the logic is in reset from
        # fall + 3 to the cycle before release + 3.
        first, last = fall + RESET_LAG, fall + length + RESET_LAG - 1
        if length < RESET_LAG:
            raise ModelError(f"reset pulse of {length} cycles at {fall}, the minimum is {RESET_LAG}")
        if functional and any(first <= due <= last for due in self.read_data_due):
            raise ModelError(f"functional reset from {first} placed after a read whose data falls due in it")
        # Pulses of the two pins that are low together at one edge form a reset of both domains.
        # The synchronizers delay both by the same three cycles, so the domains' resets overlap
        # from the later first cycle on.
        meets = []
        for other_first, other_last, other_functional, other_register in self.pulses:
            # The testbench drives pin levels, so the earlier release would end both pulses.
            same = functional and other_functional or register and other_register
            if same and first <= other_last + 1 and other_first <= last + 1:
                raise ModelError(f"reset pulses of one pin at {other_first} and {first} overlap or touch")
            crossed = functional and other_register or register and other_functional
            if crossed and first <= other_last and other_first <= last:
                meets.append(max(first, other_first))
        self.pulses.append((first, last, functional, register))
        if functional:
            self.fn_reset.append((first, last))
            self.cuts.append((first, "both" if register else "fn"))
        elif register:
            self.cuts.append((first, "reg"))
        if register:
            self.reg_reset.append((first, last))
            self.schedule(first, lambda: self.register_reset(first))
            self.pin(first, "done", 0)
            self.pin(first, "pass", 0)
        if functional and register:
            meets.append(first)
        for cycle in sorted(set(meets)):
            self.schedule(cycle, self.both_reset)
        self.schedule(last + 1, lambda: self.try_power_on(last + 1), "power_on")

    def register_reset(self, cycle):
        self.reset_registers()
        self.record_irq(cycle)

    def both_reset(self):
        self.live = [RepairSet() for _ in range(self.nmem)]
        self.power_on_flag = True

    # OUTPUT PINS
    def pin_lines(self, last_cycle):
        values = sorted(self.irq_values, key=lambda item: item[0])
        edges = {0}
        edges.update(self.pin_events)
        edges.update(cycle + 1 for cycle, _ in values)
        for first, last in self.reg_reset:
            edges.update((first, last + 1))
        state = {"busy": 0, "done": 0, "pass": 0}
        lines = []
        for cycle in sorted(edges):
            if cycle > last_cycle:
                break
            for name, value in self.pin_events.get(cycle, []):
                state[name] = value
            irq = 0
            if not self.in_reg_reset(cycle):
                for when, value in values:
                    if when <= cycle - 1:
                        irq = int(value != 0)
            line = (cycle, state["busy"], state["done"], state["pass"], irq)
            if not lines or lines[-1][1:] != line[1:]:
                lines.append(line)
        return lines


# CASE
AFTER_RUN = ["STATUS", "ERR", "IRQ_STATUS"]
PRIORITY_PIN, PRIORITY_FN, PRIORITY_APB = 0, 1, 2
OUTCOME_NAMES = {"none": OUT_NONE, "no_fail": OUT_NO_FAIL, "repaired": OUT_REPAIRED, "unrepairable": OUT_UNREPAIRABLE}
DIRECTED_CODES = {"mb1_poweron": 1, "mb1_restart": 2, "mb2_reset_raw": 3, "mb2_reset_verify": 4, "mb2_reset_pause": 5,
                  "mb3_abort_verify": 6, "mb3_rst_verify": 7, "mb3_preset_verify": 8, "mb3_extend": 9, "mb3_fresh": 10,
                  "mb4_unselected": 11, "mb5_preset": 12, "abort_raw": 13, "abort_pause": 14}


def fill_words(spec, n, memory, seed):
    if spec.get("kind", "value") == "random":
        rng = random.Random(seed * 131 + memory)
        return [rng.getrandbits(PHYS_W) for _ in range(n)]
    return [spec.get("value", 0) & PHYS_MASK] * n


def parse_table(items, shorten_pauses=False):
    table = []
    for item in items:
        if isinstance(item, int):
            value = item
        else:
            words = item.split()
            if words[0] == "pause":
                value = encode_pause(int(words[1]))
            elif words[0] == "end":
                value = 0
            elif words[0] in ("up", "down"):
                value = encode_march(" ".join(words[1:]), words[0] == "down")
            else:
                raise ModelError(f"table entry '{item}' unknown")
        if shorten_pauses and value & 3 == KIND_PAUSE:
            value = KIND_PAUSE
        table.append(value)
    if len(table) > ELEMS:
        raise ModelError("a table holds 16 entries")
    return table + [0] * (ELEMS - len(table))


def background_mask(items):
    mask = 0
    for item in items:
        mask |= 1 << (BG_NAMES[item] if isinstance(item, str) else item)
    return mask


def repair_of(spec):
    return RepairSet.of(spec.get("rows", []), spec.get("cols", []))


class Case:
    """Plays a case description on the block model and keeps every expected value."""

    def __init__(self, data, shorten_pauses=False):
        self.data = data
        self.name = data["name"]
        self.build = data.get("build", "reduced")
        if self.build not in BUILDS:
            raise ModelError(f"build '{self.build}' unknown")
        self.nmem, self.addr_w = BUILDS[self.build]
        self.n = 1 << self.addr_w
        self.seed = data.get("seed", 1)
        self.shorten = shorten_pauses
        self.faults = {}
        for key, items in data.get("faults", {}).items():
            memory = int(key)
            if memory >= self.nmem:
                raise ModelError(f"faults of memory {memory} in a build of {self.nmem}")
            self.faults[memory] = [Fault.from_json(item) for item in items]
            for fault in self.faults[memory]:
                self.check_fault(fault)
        fill = data.get("fill", {"kind": "value", "value": 0})
        self.fills = [fill_words(fill, self.n, k, self.seed) for k in range(self.nmem)]
        self.block = Block(self.nmem, self.addr_w, self.fills, self.faults)
        self.script = []
        self.now = 1
        self.last_apb = -8
        self.end = 0
        self.reset_free = 0
        self.written = {}  # (memory, address): (cycle, data) of the last functional write
        self.reads_intact = 0
        self.reads_changed = []
        self.unexpected = []  # listed register accesses that differ from their expected values

    def check_fault(self, fault):
        addresses = [fault.a] if fault.kind != "dead_row" else [4 * fault.a]
        if fault.kind in ("coupling_idempotent", "coupling_state", "address_decoder"):
            addresses.append(fault.a2)
        if any(not 0 <= a < self.n for a in addresses) or not 0 <= fault.b <= 38 or not 0 <= fault.b2 <= 38:
            raise ModelError(f"fault {fault} outside the memory")

    # STIMULUS
    def apb_write(self, access, address, data, strobe=0xF):
        self.claim(access)
        error = self.block.apb_write(access, address, data, strobe)
        self.script.append((access - 1, 1, strobe, address, data, error))
        return error

    def apb_read(self, access, address, mask=0xFFFFFFFF):
        self.claim(access)
        value, error = self.block.apb_read(access, address)
        self.script.append((access - 1, 2, 0, address, value, error << 32 | mask))
        return value

    def claim(self, access):
        if access - 1 <= self.last_apb:
            raise ModelError(f"APB transfers overlap at cycle {access}")
        self.last_apb = access

    def fn(self, cycle, memory, write, address, data=0):
        value = self.block.fn_access(cycle, memory, write, address, data)
        if write:
            self.script.append((cycle, 3, memory, address, data & DATA_MASK, 0))
            self.written[(memory, address)] = (cycle, data & DATA_MASK)
        else:
            self.script.append((cycle, 4, memory, address, value, 0))
            if not self.block.in_fn_reset(cycle) and not self.block.in_fn_reset(cycle + PORT_LAG):
                self.compare_read(cycle, memory, address, value)

    def compare_read(self, cycle, memory, address, value):
        """Keeps whether a read returns the word the case last wrote there."""
        if (memory, address) not in self.written:
            return
        when, data = self.written[(memory, address)]
        # A run that ended in between has overwritten the word, while a read in a run is dropped.
        if any(when < run.start and run.end < cycle and run.config.select >> memory & 1
               for run in self.block.runs):
            return
        if value == data:
            self.reads_intact += 1
        else:
            self.reads_changed.append((cycle, memory, address, value, data))

    def set_auto(self, cycle, level):
        self.block.advance(cycle)
        self.block.auto = level
        self.script.append((cycle, 5, 0, 0, level, 0))
        if level:
            self.block.try_power_on(cycle)

    def configure(self, step):
        writes = []
        if "mode_value" in step:
            mode_value = step["mode_value"]
        else:
            table = step.get("table", "builtin")
            mode_value = (MODE_NAMES[step.get("mode", "test")] | int(step.get("fast_row", False)) << 2
                          | int(step.get("fresh", False)) << 3 | int(table == "builtin") << 4
                          | background_mask(step.get("backgrounds", ["solid"])) << 8)
        writes.append((REG_MODE, mode_value))
        select = step.get("select_value", sum(1 << k for k in step.get("select", [0])))
        writes.append((REG_SELECT, select))
        table = step.get("table", "builtin")
        if table != "builtin":
            writes += [(REG_ELEM + 4 * i, value) for i, value in enumerate(parse_table(table, self.shorten))]
        for address, value in writes:
            if self.apb_write(self.now + 1, address, value):
                raise ModelError(f"configuration write to {address:03x} refused")
            self.now += 2

    def traffic(self, first, spec):
        memory = spec["memory"]
        spacing = spec.get("spacing", 1)
        rng = random.Random(spec.get("seed", self.seed * 7919 + memory))
        chosen = spec.get("addresses", "random")
        if chosen == "all":
            addresses = list(range(self.n))
        elif isinstance(chosen, list):
            addresses = chosen
        else:
            addresses = rng.sample(range(self.n), min(spec.get("count", 16), self.n))
        ops = []
        if not spec.get("reads_only", False):
            ops += [(True, a, rng.getrandbits(DATA_W)) for a in addresses]
        if spec.get("reads", True):
            ops += [(False, a, 0) for a in addresses]
        actions = []
        for index, (write, address, data) in enumerate(ops):
            cycle = first + index * spacing
            actions.append((cycle, PRIORITY_FN,
                            lambda c=cycle, w=write, a=address, d=data: self.fn(c, memory, w, a, d)))
        return actions

    def timed(self, start, step, actions):
        """Plays a step's actions around cycle start, waits for every run to end and reads the results."""
        runs_before = len(self.block.runs)
        if "abort" in step:
            access = start + step["abort"]
            self.block.cuts.append((access, "abort"))
            actions.append((access, PRIORITY_APB, lambda a=access: self.apb_write(a, REG_CTRL, 2)))
        resets = step.get("reset", [])
        for reset in resets if isinstance(resets, list) else [resets]:
            fall = start + reset.get("at", 0)
            length = reset["cycles"]
            functional = reset["pin"] in ("rst_n", "both")
            register = reset["pin"] in ("presetn", "both")
            self.block.reset_pulse(fall, length, functional, register)
            for kind, wanted in ((6, functional), (7, register)):
                if wanted:
                    self.script.append((fall, kind, 0, 0, 0, 0))
                    self.script.append((fall + length, kind, 0, 0, 1, 0))
            self.reset_free = fall + length + RESET_LAG
        for spec in step.get("traffic", []):
            actions += self.traffic(start + spec.get("at", 0), spec)
        for read in step.get("reads", []):
            access = start + read["at"]
            actions.append((access, PRIORITY_APB, lambda a=access, r=read: self.listed_read(a, r)))
        for write in step.get("writes", []):
            access = start + write["at"]
            actions.append((access, PRIORITY_APB, lambda a=access, w=write: self.listed_write(a, w)))
        last = start
        for cycle, _, action in sorted(actions, key=lambda item: (item[0], item[1])):
            action()
            last = max(last, cycle)
        self.block.settle()
        self.now = max(self.now, last + 3)
        if len(self.block.runs) > runs_before:
            self.now = max(self.now, max(run.end for run in self.block.runs[runs_before:]) + 2)
        if len(self.block.runs) > runs_before or step["do"] == "run":
            self.read_results()

    def listed_read(self, access, read):
        mask = read.get("mask", 0xFFFFFFFF)
        value = self.apb_read(access, address_of(read["reg"], read.get("memory", 0)), mask)
        if "expect" in read:
            error = self.script[-1][5] >> 32
            wanted = (read["expect"], read.get("error", 0))
            if (value & mask, error) != (wanted[0] & mask, wanted[1]):
                self.unexpected.append(f"{read['reg']} read in cycle {access}: {value:x} pslverr {error}, "
                                       f"expected {wanted[0]:x} pslverr {wanted[1]}")

    def listed_write(self, access, write):
        error = self.apb_write(access, address_of(write["reg"], write.get("memory", 0)), write["value"])
        if "error" in write and error != write["error"]:
            self.unexpected.append(f"{write['reg']} write in cycle {access}: pslverr {error}, "
                                   f"expected {write['error']}")

    def read_results(self):
        names = [(name, 0) for name in AFTER_RUN]
        names += [(name, k) for k in range(self.nmem) for name in MEM_OFFSETS]
        for name, memory in names:
            self.apb_read(self.now + 1, address_of(name, memory))
            self.now += 2
        self.now += 2

    # STEPS
    def step_run(self, step):
        self.configure(step)
        start = self.now + 1
        if step.get("start_at_reset_end"):
            if self.reset_free < start:
                raise ModelError("the configuration does not fit before the reset ends")
            start = self.reset_free
        self.timed(start, step, [(start, PRIORITY_APB, lambda: self.apb_write(start, REG_CTRL, 1))])

    def step_power_on(self, step):
        start = self.now
        auto = start + step.get("auto_at", 0)
        self.timed(start, step, [(auto, PRIORITY_PIN, lambda: self.set_auto(auto, 1))])

    def step_auto(self, step):
        self.set_auto(self.now, step["level"])
        self.now += 2

    def step_reset(self, step):
        # A step with "pulses" places several pulses, each at its own offset.
        timed = {key: step[key] for key in ("reads", "writes", "abort") if key in step}
        timed.update({"do": "reset", "reset": step.get("pulses", step)})
        self.timed(self.now, timed, [])

    def step_traffic(self, step):
        # A step of one memory uses "reads" as a traffic option, a step with a list of memories
        # uses it for register reads as the run steps do.
        timed = {"do": "traffic", "traffic": step.get("traffic", [step])}
        for key in ("reset", "reads") if "traffic" in step else ("reset",):
            if key in step:
                timed[key] = step[key]
        self.timed(self.now, timed, [])

    def step_read_results(self, step):
        self.read_results()

    def step_load_repair(self, step):
        memory = step["memory"]
        repair = repair_of(step)
        rows = step.get("rows_value", repair.row_word(self.addr_w))
        cols = step.get("cols_value", repair.col_word())
        for offset, value in ((0x20, rows), (0x24, cols)):
            self.apb_write(self.now + 1, REG_MEM + MEM_STRIDE * memory + offset, value)
            self.now += 2
        self.now += 2

    def step_write(self, step):
        self.apb_write(self.now + 1, address_of(step["reg"], step.get("memory", 0)), step["value"],
                       step.get("strobe", 0xF))
        self.now += 2

    def step_read(self, step):
        self.listed_read(self.now + 1, step)
        self.now += 2

    def step_wait(self, step):
        self.now += step["cycles"]

    def play(self):
        for step in self.data["steps"]:
            handler = getattr(self, "step_" + step["do"], None)
            if handler is None:
                raise ModelError(f"step '{step['do']}' unknown")
            handler(step)
        self.block.settle()
        self.block.advance(self.now)
        self.end = self.now + 4
        self.script.sort(key=lambda line: line[0])
        for k, memory in enumerate(self.block.memories):
            cycles = [access[0] for access in memory.trace]
            if cycles != sorted(cycles) or len(set(cycles)) != len(cycles):
                raise ModelError(f"memory {k} has two storage accesses in one cycle")
        return self

    # SELF-CHECKS
    def verify(self, check_pause=True):
        problems = []
        runs = self.block.runs
        for number, run in enumerate(runs):
            for k, (words, live, fresh, outcome, solution, _) in run.analyses.items():
                start = None if fresh else live
                if not words:
                    continue
                exists = repair_exists(words, start)
                if (outcome == OUT_REPAIRED) != exists:
                    problems.append(f"run {number} memory {k}: analyzer outcome {outcome}, brute force {exists}")
                if outcome == OUT_REPAIRED:
                    if not solution.covers(words):
                        problems.append(f"run {number} memory {k}: solution does not cover every fail")
                    base = 0 if fresh else live.size()
                    if solution.size() != base + fewest_spares(words, start):
                        problems.append(f"run {number} memory {k}: solution is not the smallest")
        expected = self.data.get("check", {})
        for number, wanted in enumerate(expected.get("runs", [])):
            if number >= len(runs):
                problems.append(f"run {number} expected, {len(runs)} ran")
                continue
            problems += self.check_run(number, runs[number], wanted)
        if "run_count" in expected and len(runs) != expected["run_count"]:
            problems.append(f"{len(runs)} runs, expected {expected['run_count']}")
        if "power_on_flag" in expected and self.block.power_on_flag != expected["power_on_flag"]:
            problems.append(f"power-on flag {int(self.block.power_on_flag)} at the end")
        for memory, spec in expected.get("live", {}).items():
            seen = self.block.live[int(memory)]
            if not self.same_set(seen, spec):
                problems.append(f"memory {memory}: live rows {seen.valid_rows()} cols {seen.valid_cols()} "
                                f"at the end, expected {spec}")
        if expected.get("intact"):
            if not self.reads_intact:
                problems.append("no functional read of a written word")
            for cycle, memory, address, value, data in self.reads_changed[:4]:
                problems.append(f"memory {memory}: read of {address} in cycle {cycle} returns {value:09x}, "
                                f"written {data:09x}")
        if "start" in expected:
            problems += [f"run {number} starts in {runs[number].start}, expected {cycle}"
                         for number, cycle in enumerate(expected["start"])
                         if number < len(runs) and runs[number].start != cycle]
        if "lost_starts" in expected and self.block.lost_starts != expected["lost_starts"]:
            problems.append(f"starts lost in {self.block.lost_starts}, expected {expected['lost_starts']}")
        problems += self.unexpected
        if "err" in expected and self.block.err != expected["err"]:
            problems.append(f"ERR {self.block.err:x}, expected {expected['err']:x}")
        if check_pause and expected.get("needs_pause"):
            plain = Case(self.data, shorten_pauses=True).play()
            for k in expected["needs_pause"]:
                full_fails = sum(run.results.get(k, MemoryResult()).fails_raw for run in runs)
                short_fails = sum(run.results.get(k, MemoryResult()).fails_raw for run in plain.block.runs)
                if not full_fails or short_fails:
                    problems.append(f"memory {k}: {full_fails} raw fails with pauses, {short_fails} without")
        return problems

    def check_run(self, number, run, wanted):
        problems = []
        for key in ("passed", "aborted", "completed"):
            if key in wanted and getattr(run, key) != wanted[key]:
                problems.append(f"run {number}: {key} {getattr(run, key)}, expected {wanted[key]}")
        for key, field_name in (("outcome", "outcome"), ("good", "good"), ("fails_raw", "fails_raw"),
                                ("fails_verify", "fails_verify")):
            for memory, value in wanted.get(key, {}).items():
                result = run.results.get(int(memory))
                seen = getattr(result, field_name) if result else None
                if key == "outcome":
                    value = OUTCOME_NAMES[value]
                if seen != value:
                    problems.append(f"run {number} memory {memory}: {key} {seen}, expected {value}")
        if "power_on" in wanted and run.config.power_on != wanted["power_on"]:
            problems.append(f"run {number}: power-on {run.config.power_on}, expected {wanted['power_on']}")
        for memory, spec in wanted.get("live", {}).items():
            seen = run.live_after[int(memory)]
            if not self.same_set(seen, spec):
                problems.append(f"run {number} memory {memory}: live rows {seen.valid_rows()} cols "
                                f"{seen.valid_cols()}, expected {spec}")
        return problems

    @staticmethod
    def same_set(repair, spec):
        return (sorted(repair.valid_rows()) == sorted(spec.get("rows", []))
                and sorted(repair.valid_cols()) == sorted(spec.get("cols", [])))

    def summary(self):
        parts = []
        for run in self.block.runs:
            mode = {0: "test", 1: "repair", 2: "verify"}[run.config.mode]
            state = "pass" if run.passed else ("aborted" if run.aborted else "fail")
            memories = []
            for k, result in sorted(run.results.items()):
                text = f"m{k} {result.fails_raw}/{result.fails_verify}"
                if run.config.mode == MODE_REPAIR:
                    text += " " + {0: "none", 1: "no fail", 2: "repaired", 3: "unrepairable"}[result.outcome]
                    if result.outcome == OUT_REPAIRED:
                        text += f" r{result.solution.valid_rows()} c{result.solution.valid_cols()}"
                memories.append(text)
            parts.append(f"{mode} {run.end - run.start} cycles {state} [{', '.join(memories)}]")
        return "; ".join(parts) or "no run"


def load_case(path, shorten_pauses=False):
    with open(path) as handle:
        return Case(json.load(handle), shorten_pauses)
