#!/usr/bin/env python3
import argparse
import os
import sys
from collections import deque

FUNNEL = 64
CREDITS = 6
STORE_LATENCY = 4
OUTPUT_LATENCY = 4
CHUNK = 16
POLYNOMIAL = {9: 0x211, 4: 0x13}
ERRORS = ("index", "short", "long", "order", "truncated", "aborted", "capture")
INDEX, SHORT, LONG, ORDER, TRUNCATED, ABORTED, CAPTURE = (1 << bit for bit in range(7))


class Mismatch(Exception):
    pass


# VECTOR FILES
def read_hex(folder, name):
    with open(os.path.join(folder, name)) as handle:
        return [int(line, 16) for line in handle.read().split()]


def read_events(folder):
    events = {"sample": [], "decode": [], "issue": [], "abnormal": [], "open": [], "close": []}
    path = os.path.join(folder, "events.txt")
    with open(path) as handle:
        lines = handle.read().splitlines()
    body = lines[lines.index(next(line for line in lines if line.startswith("cycle "))) + 1 :]
    for line in body:
        cycle, text = line.split(None, 1)
        cycle = int(cycle)
        words = text.split()
        if words[0] == "sample":
            events["sample"].append((cycle, int(words[1]), int(words[3], 16)))
        elif text.startswith("decode bits"):
            first, last = words[2].split("..")
            events["decode"].append((cycle, int(first), int(last)))
        elif text.startswith("decode abnormal"):
            events["abnormal"].append((cycle, text))
        elif words[0] == "issue":
            events["issue"].append((cycle, text[len("issue ") :]))
        elif words[0] == "stream" and words[2].startswith("opens"):
            events["open"].append(cycle)
        elif words[0] == "stream" and words[2] == "closes":
            events["close"].append(cycle)
    return events


class Mode:
    def __init__(self, m, line):
        mode0 = line & 0xFFFFFFFF
        mode1 = (line >> 32) & 0xFFFFFFFF
        mode2 = line >> 64
        self.n = mode0 & 0x1FF
        self.length = ((mode0 >> 16) & 0x1FFF) + 1
        self.channels = (mode1 & 0xF) + 1
        self.width = ((mode1 >> 4) & 0x7) + 2
        self.depth = ((mode1 >> 8) & 0xFF) + 1
        self.cadence = ((mode1 >> 16) & 0x7) + 1
        self.diag = (mode1 >> 24) & 1
        self.window = mode2 & 0x3FF
        self.full = (1 << self.n) - 1
        self.word = 2 * m


def columns(m):
    order = (1 << m) - 1
    powers = []
    value = 1
    for _ in range(order):
        powers.append(value)
        value <<= 1
        if value >> m:
            value ^= POLYNOMIAL[m]
    return [powers[j] | (powers[(3 * j) % order] << m) for j in range(order)]


# DECODER STATE
class Decoder:
    """Index decoder state of one stream, cloned before an item is tried."""

    def __init__(self, mode):
        self.mode = mode
        self.channels = mode.channels
        self.width = mode.width
        self.pattern_open = False
        self.slices = 0
        self.pending = False
        self.payload = []
        self.data = 0
        self.closing = False
        self.end_pad = False
        self.end_flush = False
        self.errors = 0

    def clone(self):
        other = Decoder.__new__(Decoder)
        other.__dict__.update(self.__dict__)
        other.payload = list(self.payload)
        return other

    def expected_width(self):
        return self.mode.word if self.mode.diag and self.pending else 0

    def room(self):
        return self.pattern_open and self.slices < self.mode.length

    def discard(self):
        self.errors |= ORDER if not self.pattern_open else LONG

    def data_chunks(self, role, extra):
        chunks = []
        offset = 0
        while offset < self.mode.n:
            size = min(CHUNK, self.mode.n - offset)
            chunks.append(dict(extra, kind="data", role=role, size=size, offset=offset))
            offset += size
        return chunks


def codeword_length(peek, width, m, e):
    """Length of the codeword at the head, or None while its length is not yet known."""
    prefix = []
    for offset in range(4):
        bit = peek(offset, 1)
        if bit is None:
            return None
        prefix.append(bit)
        if bit == 0:
            break
    if prefix == [0]:
        return 1 + width + e
    if prefix == [1, 0]:
        count = peek(2, 1)
        return None if count is None else 3 + width + m + m * count + e
    if prefix == [1, 1, 0]:
        return 11
    if prefix == [1, 1, 1, 0]:
        return 4
    opcode = peek(4, 3)
    if opcode is None:
        return None
    if opcode == 0:
        flag = peek(7, 1)
        return None if flag is None else (15 if flag else 8)
    if opcode == 2:
        kind = peek(7, 2)
        if kind is None:
            return None
        return {1: 17, 2: 9 + m}.get(kind, 9)
    if opcode == 3:
        return 15
    return 7


class StreamCheck:
    def __init__(self, folder, m):
        self.m = m
        self.summary = read_hex(folder, "summary.hex")
        self.modes = [Mode(m, line) for line in read_hex(folder, "modes.hex")]
        self.trace = read_hex(folder, "trace.hex")
        self.scan_in = read_hex(folder, "scan_in.hex")
        self.records = read_hex(folder, "records.hex")
        self.events = read_events(folder)
        self.columns = columns(m)
        if len(self.trace) != self.summary[0] or len(self.scan_in) != self.summary[1]:
            raise Mismatch("summary line counts disagree with trace.hex or scan_in.hex")
        if len(self.modes) != self.summary[8] or len(self.records) != self.summary[2]:
            raise Mismatch("summary line counts disagree with modes.hex or records.hex")

    def fail(self, t, text):
        raise Mismatch("cycle %d, stream %d: %s" % (t, self.stream, text))

    def field(self, bit):
        return [(line >> bit) & 1 for line in self.trace]

    # RUN
    def run(self):
        trace = self.trace
        self.tst_en = self.field(16)
        self.ready_trace = self.field(17)
        self.shift_trace = self.field(18)
        self.valid_trace = self.field(19)
        self.mode_writes = [t for t, line in enumerate(trace) if (line >> 39) & 1]
        self.dictionary = [None] * 256
        self.err = 0
        self.samples = []
        self.decodes = []
        self.issues = []
        self.abnormal = []
        self.opens = []
        self.closes = []
        self.compared = []
        self.shifts = 0
        self.rises = [t for t in range(len(trace)) if self.tst_en[t] and (t == 0 or not self.tst_en[t - 1])]

        # front end
        self.stream = -1
        self.open = False
        self.armed = True
        self.stop = False
        self.bits = []
        self.pos = 0
        self.channels = 0
        self.dec = None
        self.credits = CREDITS
        self.returns = set()
        self.last_sample = 0

        # sequencer
        self.queue = deque()
        self.last_pop = -(10**9)
        self.seq_mode = None
        self.cnt = 0
        self.pend = False
        self.seq_open = False
        self.prev = 0
        self.capture_pop = None
        self.capture_late = False
        self.pattern = 0
        self.since = 8
        self.idle = True
        self.shift_cycles = []
        self.words = set()

        for t in range(len(trace)):
            self.cycle(t)

        self.finish()
        return self

    def cycle(self, t):
        en = self.tst_en[t]
        quiet = not self.shift_cycles or self.shift_cycles[-1] < t - 4
        opening = not self.open and self.armed and en and self.idle and quiet

        # SAMPLING
        occ = len(self.bits) - self.pos
        ready = int(self.open and not self.stop and occ + self.channels <= FUNNEL)
        if ready != self.ready_trace[t]:
            self.fail(t, "tst_ready %d, trace says %d (funnel %d bits, C %d)" % (ready, self.ready_trace[t], occ, self.channels))

        # DECODER
        closing_now = None
        used_credit = False
        if self.open:
            closing_now, used_credit = self.decode(t, occ)

        # SEQUENCER
        popped = self.sequence(t)

        # END OF CYCLE
        self.credits += -int(used_credit) + int(t in self.returns)
        if self.credits < 0:
            self.fail(t, "credit count below zero")
        if popped and popped != "end":
            self.returns.add(t + 1)
        if self.open:
            if ready and en:
                value = self.trace[t] & 0xFFFF
                self.samples.append((t, self.channels, value & ((1 << self.channels) - 1)))
                self.bits += [(value >> c) & 1 for c in range(self.channels)]
                self.last_sample = self.channels
            self.channels = self.dec.channels
            if not en:
                self.stop = True
            if closing_now:
                self.close(t, closing_now)
        elif not en:
            self.armed = True
        if opening:
            self.start_stream(t)

    def start_stream(self, t):
        self.stream += 1
        if self.stream >= len(self.modes):
            self.fail(t, "a stream opens with no modes.hex line left")
        if self.stream > 0:
            writes = [w for w in self.mode_writes if self.opens[-1] < w <= t]
            rise = max(r for r in self.rises if r <= t)
            if len(writes) != 1 or writes[0] + 8 > rise:
                self.fail(t, "mode write %s not between the previous open and 8 cycles before tst_en rises at %d" % (writes, rise))
        mode = self.modes[self.stream]
        self.opens.append(t)
        self.open = True
        self.armed = False
        self.stop = False
        self.bits = []
        self.pos = 0
        self.last_sample = 0
        self.channels = mode.channels
        self.dec = Decoder(mode)
        self.seq_mode = mode
        self.idle = False

    def close(self, t, how):
        # Only the padding of the last sample may follow a normal end of stream, and the tester drives it as zeros.
        left = self.bits[self.pos :]
        if how == "normal" and left and (len(left) >= self.last_sample or any(left)):
            self.fail(t, "%d bits after the end of stream (last sample %d bits): %s" % (len(left), self.last_sample, left[:32]))
        self.open = False
        self.closes.append(t)
        self.bits = []
        self.pos = 0

    # ITEMS
    def peek(self, offset, width):
        start = self.pos + offset
        if start + width > len(self.bits):
            return None
        value = 0
        for bit in self.bits[start : start + width]:
            value = (value << 1) | bit
        return value

    def decode(self, t, occ):
        dec = self.dec
        if dec.closing and not dec.payload:
            self.issue(t, {"op": "end", "pad": dec.end_pad, "flush": dec.end_flush, "abort": False})
            return "normal", False

        if dec.payload:
            length = dec.payload[0]["size"]
        else:
            length = codeword_length(self.peek, dec.width, self.m, dec.expected_width())
        if length is None or length > occ:
            if self.stop:
                active = dec.pattern_open or dec.pending
                truncated = occ > 0 or bool(dec.payload)
                self.err |= (TRUNCATED if truncated else 0) | (ABORTED if active else 0)
                self.abnormal.append((t, occ, int(truncated), int(active)))
                self.issue(t, {"op": "end", "pad": False, "flush": False, "abort": active})
                return "abnormal", False
            return None, False

        trial = dec.clone()
        if dec.payload:
            commands = self.chunk(trial, self.peek(0, length))
        else:
            commands = self.codeword(trial, length)
        needs = any(c["op"] not in ("write", "end") for c in commands)
        if needs and self.credits == 0 and t not in self.returns:
            return None, False

        self.decodes.append((t, self.pos, self.pos + length - 1))
        self.pos += length
        self.dec = trial
        self.err |= trial.errors
        trial.errors = 0
        for command in commands:
            self.issue(t, command)
        if len(commands) > 1:
            self.fail(t, "two commands from one item")
        return None, needs

    def codeword(self, dec, length):
        mode = dec.mode
        m = self.m
        peek = self.peek
        e = dec.expected_width()
        if peek(0, 1) == 0 or peek(0, 2) == 2:
            inverted = peek(0, 1) == 1
            head = 3 if inverted else 1
            index = peek(head, dec.width)
            positions = []
            if inverted:
                positions.append(peek(head + dec.width, m))
                if peek(2, 1):
                    positions.append(peek(head + dec.width + m, m))
            expected = peek(length - e, e) if e else None
            if not dec.room():
                dec.discard()
                return []
            dec.slices += 1
            if any(p >= mode.n for p in positions):
                dec.errors |= INDEX
            if index >= mode.depth:
                dec.errors |= INDEX
                data = 0
            else:
                data = self.entry(index) & mode.full
                for position in positions:
                    if position < mode.n:
                        data ^= 1 << position
            source = "inv" if inverted else "hit"
            return [{"op": "slice", "source": source, "data": data, "expected": expected}]

        if peek(0, 3) == 6:
            run = peek(3, 8) + 1
            if e:
                role = "repeat" if dec.room() else "discard"
                if role == "discard":
                    dec.discard()
                dec.payload = [{"kind": "word", "role": role, "size": e} for _ in range(run)]
                return []
            if not dec.room():
                dec.discard()
                return []
            shifts = min(run, mode.length - dec.slices)
            if shifts < run:
                dec.errors |= LONG
            dec.slices += shifts
            return [{"op": "repeat", "count": shifts, "expected": None}]

        if peek(0, 4) == 14:
            role = "literal" if dec.room() else "discard"
            if role == "literal":
                dec.slices += 1
            else:
                dec.discard()
            dec.data = 0
            dec.payload = dec.data_chunks(role, {})
            if e:
                dec.payload.append({"kind": "word", "role": role, "size": e})
            return []

        opcode = peek(4, 3)
        if opcode == 0:
            closes = dec.pattern_open
            if closes:
                dec.errors |= ORDER
                dec.pending = False
            dec.pattern_open = True
            dec.slices = 0
            if peek(7, 1):
                if peek(12, 3) == 7:
                    dec.errors |= ORDER
                else:
                    dec.channels = peek(8, 4) + 1
                    dec.width = peek(12, 3) + 2
            return [{"op": "start", "closes": closes}]
        if opcode == 1:
            if not dec.pattern_open:
                dec.errors |= ORDER
                return []
            if dec.slices < mode.length:
                dec.errors |= SHORT
            dec.pattern_open = False
            dec.pending = True
            return [{"op": "capture"}]
        if opcode == 2:
            kind = peek(7, 2)
            if not dec.pattern_open or kind == 3:
                dec.errors |= ORDER
                return []
            if kind == 0:
                return [{"op": "mask", "mask": "none", "masked": 0}]
            if kind == 1:
                index = peek(9, 8)
                if index >= mode.depth:
                    dec.errors |= INDEX
                    return [{"op": "mask", "mask": "all", "masked": mode.full}]
                return [{"op": "mask", "mask": "dict", "masked": self.entry(index) & mode.full}]
            chain = peek(9, m)
            if chain >= mode.n:
                dec.errors |= INDEX
                return [{"op": "mask", "mask": "all", "masked": mode.full}]
            return [{"op": "mask", "mask": "observe", "masked": mode.full & ~(1 << chain)}]
        if opcode == 3:
            index = peek(7, 8)
            role = "write"
            if dec.pattern_open:
                dec.errors |= ORDER
                role = "discard"
            elif index >= mode.depth:
                dec.errors |= INDEX
                role = "discard"
            dec.data = 0
            dec.payload = dec.data_chunks(role, {"index": index})
            return []
        if opcode == 4:
            if dec.pattern_open:
                dec.errors |= ORDER
            dec.end_pad = dec.pattern_open
            dec.end_flush = not dec.pattern_open and dec.pending and not e
            role = "discard" if dec.pattern_open else "flush"
            dec.payload = [{"kind": "word", "role": role, "size": e} for _ in range(mode.length)] if e else []
            dec.closing = True
            return []
        dec.errors |= ORDER
        return []

    def chunk(self, dec, value):
        chunk = dec.payload.pop(0)
        role = chunk["role"]
        if chunk["kind"] == "data":
            for bit in range(chunk["size"]):
                if (value >> (chunk["size"] - 1 - bit)) & 1:
                    dec.data |= 1 << (chunk["offset"] + bit)
            if dec.payload:
                return []
            if role == "literal":
                return [{"op": "slice", "source": "literal", "data": dec.data, "expected": None}]
            if role == "write":
                return [{"op": "write", "index": chunk["index"], "data": dec.data}]
            return []
        if role == "literal":
            return [{"op": "slice", "source": "literal", "data": dec.data, "expected": value}]
        if role == "flush":
            return [{"op": "slice", "source": "flush", "data": 0, "expected": value}]
        if role == "repeat":
            if dec.room():
                dec.slices += 1
                return [{"op": "repeat", "count": 1, "expected": value}]
            dec.errors |= LONG
        return []

    def entry(self, index):
        if self.dictionary[index] is None:
            raise Mismatch("stream %d reads dictionary entry %d, never written" % (self.stream, index))
        return self.dictionary[index]

    def issue(self, t, command):
        if command["op"] == "write":
            self.dictionary[command["index"]] = command["data"] & self.dec.mode.full
        else:
            command["issue"] = t
            command["left"] = command.get("count", 0)
            self.queue.append(command)
        self.issues.append((t, describe(command)))

    # SEQUENCER
    def sequence(self, t):
        mode = self.seq_mode
        shift = None
        popped = None
        if self.capture_pop is not None:
            if t == self.capture_pop:
                self.queue.popleft()
                self.pattern += 1
                self.pend = True
                self.seq_open = False
                self.cnt = 0
                self.capture_pop = None
                if self.capture_late:
                    self.err |= CAPTURE
                popped = "capture"
        elif self.queue and t >= max(self.queue[0]["issue"] + STORE_LATENCY, self.last_pop + 1):
            entry = self.queue[0]
            op = entry["op"]
            can = self.since >= mode.cadence
            padding = self.cnt < mode.length
            if op == "slice":
                if can:
                    shift = (entry["data"], entry["expected"])
                    if entry["source"] != "flush":
                        self.prev = entry["data"]
                    popped = op
            elif op == "repeat":
                if can:
                    shift = (self.prev, entry["expected"])
                    entry["left"] -= 1
                    popped = op if entry["left"] == 0 else None
            elif op == "start":
                if entry["closes"] != self.seq_open:
                    self.fail(t, "pattern start closes=%d with the sequencer's pattern open=%d" % (entry["closes"], self.seq_open))
                if self.seq_open and padding:
                    if can:
                        shift = (0, None)
                        popped = op if self.cnt + 1 == mode.length else None
                else:
                    popped = op
            elif op == "mask":
                popped = op
            elif op == "capture":
                if padding:
                    if can:
                        shift = (0, None)
                else:
                    latency = self.summary[6]
                    complete = t + 8 + 2 * latency
                    self.capture_late = complete > t + mode.window
                    self.capture_pop = complete if self.capture_late else t + mode.window
            elif op == "end":
                if entry["abort"]:
                    popped = op
                elif entry["pad"] and padding:
                    if can:
                        shift = (0, None)
                        popped = op if self.cnt + 1 == mode.length else None
                elif entry["flush"]:
                    if entry["left"] == 0:
                        entry["left"] = mode.length
                    if can:
                        shift = (0, None)
                        entry["left"] -= 1
                        popped = op if entry["left"] == 0 else None
                else:
                    popped = op

        if bool(shift) != bool(t + 1 < len(self.trace) and self.shift_trace[t + 1]):
            self.fail(t, "shift decided %d, trace has chain_shift_en %d in the next cycle" % (bool(shift), not shift))
        if shift:
            self.make_shift(t, shift, mode)
        if popped and popped != "capture":
            self.queue.popleft()
            if popped == "start":
                if self.seq_open:
                    self.pend = False
                self.seq_open = True
                self.cnt = 0
                self.prev = 0
            elif popped == "end":
                self.pend = False
                self.seq_open = False
                self.cnt = 0
                self.idle = True
        if popped:
            self.last_pop = t
        self.since = 1 if shift else min(8, self.since + 1)
        return popped

    def make_shift(self, t, shift, mode):
        data, expected = shift
        data &= mode.full
        if self.shifts >= len(self.scan_in) or self.scan_in[self.shifts] != data:
            seen = self.scan_in[self.shifts] if self.shifts < len(self.scan_in) else None
            self.fail(t, "shift %d data 0x%x, scan_in.hex has %s" % (self.shifts, data, seen if seen is None else hex(seen)))
        self.shifts += 1
        self.shift_cycles.append(t)
        if self.pend:
            self.words.add(t + OUTPUT_LATENCY)
            if expected is not None:
                self.compared.append((t + OUTPUT_LATENCY, self.pattern - 1, self.cnt, expected, mode.n))
        self.cnt += 1

    # FINAL CHECKS
    def finish(self):
        t = len(self.trace) - 1
        if self.open or self.stream + 1 != len(self.modes) or self.queue or not self.idle:
            self.fail(t, "the run ends with a stream open, a stream never opened or the queue not empty")
        if self.shifts != len(self.scan_in):
            self.fail(t, "%d shifts, scan_in.hex has %d" % (self.shifts, len(self.scan_in)))
        for cycle in range(len(self.trace)):
            if self.valid_trace[cycle] != (cycle in self.words):
                self.fail(cycle, "tst_out_valid %d, trace says %d" % (cycle in self.words, self.valid_trace[cycle]))
        if self.err != self.summary[3]:
            self.fail(t, "ERR 0x%02x (%s), summary says 0x%02x" % (self.err, error_names(self.err), self.summary[3]))
        self.check_words()
        self.check_events()

    def check_words(self):
        failing = []
        for cycle, pattern, unload, expected, n in self.compared:
            line = self.trace[cycle]
            if not (line >> 38) & 1:
                self.fail(cycle, "a compared word is not checked in the trace")
            diff = ((line >> 20) & ((1 << (2 * self.m)) - 1)) ^ expected
            if diff:
                failing.append((pattern, unload, diff, n))
        if len(failing) != self.summary[5]:
            self.fail(len(self.trace) - 1, "%d compared words differ, summary says %d" % (len(failing), self.summary[5]))
        if len(self.records) != len(failing):
            self.fail(len(self.trace) - 1, "%d failing cycles, records.hex has %d" % (len(failing), len(self.records)))
        index = {column: j for j, column in enumerate(self.columns)}
        low = (1 << self.m) - 1
        for (pattern, unload, diff, n), record in zip(failing, self.records):
            head0, head1 = record >> 32, record & 0xFFFFFFFF
            kind = (head0 >> 29) & 3
            a, b = (head1 >> 13) & 0x1FF, (head1 >> 22) & 0x1FF
            where = "record of p%d k%d" % (pattern, unload)
            if not head0 >> 31 or head0 & 0xFFFFF != pattern or head1 & 0x1FFF != unload:
                raise Mismatch("%s: records.hex has pattern %d cycle %d" % (where, head0 & 0xFFFFF, head1 & 0x1FFF))
            single = index.get(diff)
            pairs = [(j, index[diff ^ self.columns[j]]) for j in range(n) if index.get(diff ^ self.columns[j], n) < n]
            pairs = sorted(set(tuple(sorted(pair)) for pair in pairs if pair[0] != pair[1]))
            if single is not None and single < n:
                want = (1, single, 0)
            elif len(pairs) == 1:
                want = (2,) + pairs[0]
            else:
                want = (3, diff & low, diff >> self.m)
            if (kind, a, b) != want:
                raise Mismatch("%s: difference 0x%x names %s, records.hex has %s" % (where, diff, want, (kind, a, b)))

    def check_events(self):
        events = self.events
        lists = (
            ("stream opens", self.opens, events["open"]),
            ("stream closes", self.closes, events["close"]),
            ("samples", self.samples, events["sample"]),
            ("consumed items", self.decodes, events["decode"]),
            ("issued commands", self.issues, events["issue"]),
            ("abnormal closes", [a[0] for a in self.abnormal], [a[0] for a in events["abnormal"]]),
        )
        for name, mine, model in lists:
            for position, (left, right) in enumerate(zip(mine, model)):
                if left != right:
                    raise Mismatch("%s differ at entry %d: reader %s, model %s" % (name, position, left, right))
            if len(mine) != len(model):
                raise Mismatch("%s: reader has %d, model %d" % (name, len(mine), len(model)))
        for (t, occ, truncated, active), (_, text) in zip(self.abnormal, events["abnormal"]):
            want = "funnel %d bits, truncated=%d aborted=%d" % (occ, truncated, active)
            if want not in text:
                raise Mismatch("abnormal close at %d: reader %s, model %s" % (t, want, text))


def describe(command):
    op = command["op"]
    if op == "slice":
        text = "slice %s data 0x%x" % (command["source"], command["data"])
    elif op == "repeat":
        text = "repeat x%d" % command["count"]
    elif op == "start":
        text = "pattern start closes=%d" % command["closes"]
    elif op == "mask":
        text = "mask %s masked 0x%x" % (command["mask"], command["masked"])
    elif op == "write":
        text = "write index %d data 0x%x" % (command["index"], command["data"])
    elif op == "end":
        text = "end pad=%d flush=%d abort=%d" % (command["pad"], command["flush"], command["abort"])
    else:
        text = op
    if command.get("expected") is not None:
        text += " expected 0x%x" % command["expected"]
    return text


def error_names(err):
    return ",".join(name for bit, name in enumerate(ERRORS) if (err >> bit) & 1) or "none"


def check(folder, m):
    """Walks the stream of one vector folder; raises Mismatch on the first disagreement."""
    return StreamCheck(folder, m).run()


def main():
    parser = argparse.ArgumentParser(description="Independent reader of a vector folder's stream")
    parser.add_argument("folder", nargs="+")
    parser.add_argument("--m", type=int, choices=(9, 4), default=9)
    args = parser.parse_args()
    failed = 0
    for folder in args.folder:
        try:
            result = check(folder, args.m)
            print("%s: %d streams, %d items, %d commands, %d shifts, %d compared words" % (
                folder, len(result.opens), len(result.decodes), len(result.issues), result.shifts, len(result.compared)))
        except (Mismatch, OSError, ValueError) as error:
            print("%s: FAIL %s" % (folder, error))
            failed += 1
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
