#!/usr/bin/env python3
"""Writes the vector files of one top-level test from a case file.

Usage: python3 dv/model/gd_gen.py CASE.json -o FOLDER
       python3 dv/model/gd_gen.py CASE.json... -o PARENT   (one folder per case name)

A case file is one JSON object:

    name        text, used in messages
    m           9 (full build) or 4 (reduced build)
    seed        integer for every random choice (default 1)
    latency     clock-controller latency in clocks (default 2)
    drain       0: the log is read after the run, 1: during it at one record per
                eight clocks, 2: during it at one record per nine clocks, slower
                than the no-loss rate (default 0)
    streams     list of streams, run back to back in order
    chains      list of chain faults, see below
    expect      optional checks on the model's own prediction, see below
    capture     optional capture through the on-chip clock controller, the keys of
                occ_capture.Capture; a stream window may then be "bound", the
                smallest window that its latency bound allows

A stream:

    mode             n, l, channels, width, depth, cadence, diag, window
                     (defaults: channels 16, width 8, depth 256, cadence 1,
                     diag false, window 64)
    gap              extra clocks before tst_en rises (default 2)
    stop_after_bits  the tester drops tst_en once this many stream bits are
                     sampled; the rest of the stream is never driven
    stop_after_end_words
                     as stop_after_bits, placed after this many expected
                     words of the end of stream
    no_end           true: no end-of-stream codeword is appended
    items            list of stream items, see below

Stream items (field "op"):

    isp       compressed image-pipeline patterns: patterns, lanes, pool,
              line_repeat, noise, literal, mask (a mask item for every
              pattern), channels/width (format on the first pattern start).
              The dictionary is written first from the most frequent slices.
    hits      patterns of plain hits: patterns, entries (how many entries to
              write first, spread over the index range)
    random    count random codewords, malformed ones included
    clean     well-formed random patterns: patterns, format (chance of a
              format change per pattern start), mask (chance of a mask
              select), writes (dictionary writes before each pattern)
    fill      slices plain hits of written entries, without start or capture
    write     index, data (integer, "random", or {"chains": [...]})
    start     optional channels, width, or width_code (7 is illegal)
    hit       index
    inv       index, pos (one or two positions)
    repeat    run (0 to 255, run + 1 shifts)
    literal   data (integer or "random")
    mask      kind (0 to 3), index or chain
    capture, end
    reserved  opcode (5 to 7)
    raw       bits, a string of 0 and 1 placed as they are

Every codeword that carries expected words takes them from the model unless
the item lists "expected" (integers, in stream order).

Chain faults: {"x": chain}, {"stuck": chain, "value": 0 or 1},
{"flip": chain, "pattern": p, "cycle": k}, and {"flip_every": period,
"patterns": count, "length": L, "offset": first cycle, "count": chains per
failing cycle, "chains": list to draw from, or "n": draw from 0 to n - 1}.
Pattern numbers count captures from the start of the run.

When the overflow is not predictable (summary line 4 is 0xFFFFFFFF),
records.hex still lists the record of every failing cycle, and the records
read must be a subsequence of it.

Expectations: "err" (list of error names), "min_rate" (plain-hit shifts per
clock, checked per pattern), "diffs" (list of [S1, S3] in push order),
"records" (list of [kind, a, b]), "straddle" (a codeword must straddle a
channel-count change), "overflow" ("zero" or "sum"), "funnel_at_stop" (bits
the funnel must hold when tst_en falls), "log_full" (enough failing cycles
with no drain that the fail log and the syndrome queue are full together),
"late_captures" (how many capture handshakes miss the window).
"""

import argparse
import json
import os
import random
import sys

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

from model import compress, gf, occ_capture  # noqa: E402
from model.codec import DIAG_INTERVAL, LOG_DEPTH, SYND_DEPTH, Codec, Faults, ModelError, StreamPlan  # noqa: E402
from model.stream import Mode, StreamBuilder, field_bits  # noqa: E402

TRACE_TAIL = 64


def make_mode(m, fields):
    return Mode(
        m,
        n=fields["n"],
        length=fields["l"],
        channels=fields.get("channels", 16),
        width=fields.get("width", 8),
        depth=fields.get("depth", 256),
        cadence=fields.get("cadence", 1),
        diag=fields.get("diag", False),
        window=fields.get("window", 64),
    )


def data_value(rng, spec, n):
    if spec == "random":
        return rng.getrandbits(n)
    if isinstance(spec, dict):
        value = 0
        for chain in spec["chains"]:
            value |= 1 << chain
        return value
    return int(spec)


class CaseBuilder:
    def __init__(self, case):
        self.case = case
        self.m = case["m"]
        self.rng = random.Random(case.get("seed", 1))
        self.written = set()

    def stream(self, spec):
        mode = make_mode(self.m, spec["mode"])
        builder = StreamBuilder(mode)
        self.mode = mode
        self.builder = builder
        for item in spec.get("items", []):
            self.item(item)
        if not spec.get("no_end") and not builder.st.ended:
            builder.codeword("end")
        stop_after = spec.get("stop_after_bits")
        if "stop_after_end_words" in spec:
            end = [position for position, kind in builder.marks if kind == "end"][-1]
            stop_after = end + 7 + spec["stop_after_end_words"] * 2 * self.m
        return StreamPlan(
            mode,
            builder.bits,
            builder.slots,
            builder.fixed,
            gap=spec.get("gap", 2),
            stop_after=stop_after,
            marks=builder.marks,
        )

    def emit(self, kind, expected=None, **fields):
        if kind == "write":
            st = self.builder.st
            if not st.pattern_open and fields["index"] < self.mode.depth:
                self.written.add(fields["index"])
        self.builder.codeword(kind, expected=expected, **fields)

    def start(self, item):
        fields = {}
        if "width_code" in item:
            fields = {"format": 1, "channels_code": item.get("channels", 16) - 1, "width_code": item["width_code"]}
        elif "channels" in item or "width" in item:
            st = self.builder.st
            channels = item.get("channels", st.channels)
            width = item.get("width", st.width)
            fields = {"format": 1, "channels_code": channels - 1, "width_code": width - 2}
        self.emit("start", **fields)

    def item(self, item):
        op = item["op"]
        rng = self.rng
        mode = self.mode
        expected = item.get("expected")
        if op == "isp":
            self.isp(item)
        elif op == "hits":
            self.hits(item)
        elif op == "random":
            self.random_items(item["count"])
        elif op == "clean":
            self.clean(item)
        elif op == "fill":
            for _ in range(item["slices"]):
                self.emit("hit", index=self.rng.choice(self.usable()))
        elif op == "write":
            self.emit("write", index=item["index"], data=data_value(rng, item.get("data", "random"), mode.n))
        elif op == "start":
            self.start(item)
        elif op in ("hit", "inv"):
            self.emit(op, expected, index=item["index"], pos=item.get("pos", []))
        elif op == "repeat":
            self.emit("repeat", expected, run=item["run"])
        elif op == "literal":
            self.emit("literal", expected, data=data_value(rng, item.get("data", "random"), mode.n))
        elif op == "mask":
            self.emit("mask", mask_kind=item["kind"], index=item.get("index", 0), chain=item.get("chain", 0))
        elif op in ("capture", "end"):
            self.emit(op, expected)
        elif op == "reserved":
            self.emit("reserved", opcode=item.get("opcode", 5))
        elif op == "raw":
            self.builder.raw(item["bits"])
        else:
            raise ValueError("unknown item " + op)

    def isp(self, item):
        mode = self.mode
        patterns = compress.isp_cubes(
            self.rng,
            mode.n,
            mode.length,
            item.get("patterns", 2),
            lanes=item.get("lanes", 8),
            pool=item.get("pool", 16),
            line_repeat=item.get("line_repeat", 0.3),
            noise=item.get("noise", 0.1),
            literal=item.get("literal", 0.05),
        )
        width = item.get("width", self.builder.st.width)
        capacity = min(mode.depth, 1 << width, item.get("entries", 256))
        dictionary = compress.build_dictionary(patterns, capacity)
        for index, value in enumerate(dictionary):
            self.emit("write", index=index, data=value)
        for number, slices in enumerate(patterns):
            if number == 0 and ("channels" in item or "width" in item):
                self.start({"channels": item.get("channels", 16), "width": width})
            else:
                self.emit("start")
            if item.get("mask"):
                mask = item["mask"]
                self.emit("mask", mask_kind=mask["kind"], index=mask.get("index", 0), chain=mask.get("chain", 0))
            for kind, fields in compress.encode_pattern(slices, dictionary):
                self.emit(kind, **fields)
            self.emit("capture")

    def hits(self, item):
        mode = self.mode
        width = self.builder.st.width
        top = min(mode.depth, 1 << width)
        count = min(top, item.get("entries", 8))
        indices = sorted(set([0, top - 1] + [self.rng.randrange(top) for _ in range(count)]))[:count]
        for index in indices:
            self.emit("write", index=index, data=self.rng.getrandbits(mode.n))
        for _ in range(item.get("patterns", 2)):
            self.emit("start")
            for _ in range(mode.length):
                self.emit("hit", index=self.rng.choice(indices))
            self.emit("capture")

    def usable(self):
        st = self.builder.st
        return sorted(i for i in self.written if i < (1 << st.width) and i < self.mode.depth)

    def clean(self, item):
        rng = self.rng
        mode = self.mode
        for _ in range(item.get("patterns", 4)):
            # DICTIONARY WRITES
            for _ in range(item.get("writes", 2)):
                self.emit("write", index=rng.randrange(mode.depth), data=rng.getrandbits(mode.n))
            if not self.usable():
                top = min(mode.depth, 1 << self.builder.st.width)
                self.emit("write", index=rng.randrange(top), data=rng.getrandbits(mode.n))

            # PATTERN START
            if rng.random() < item.get("format", 0.3):
                width = rng.randint(2, 8)
                while not any(i < (1 << width) and i < mode.depth for i in self.written):
                    width += 1
                self.start({"channels": rng.randint(2, 16), "width": width})
            else:
                self.emit("start")
            if rng.random() < item.get("mask", 0.5):
                kind = rng.randrange(3)
                index = rng.choice(sorted(i for i in self.written if i < mode.depth))
                self.emit("mask", mask_kind=kind, index=index, chain=rng.randrange(mode.n))

            # SLICES
            usable = self.usable()
            slices = 0
            while slices < mode.length:
                roll = rng.random()
                if slices and roll < 0.15:
                    run = rng.randrange(min(mode.length - slices, 40))
                    self.emit("repeat", run=run)
                    slices += run + 1
                    continue
                if roll < 0.22:
                    self.emit("literal", data=rng.getrandbits(mode.n))
                elif roll < 0.4:
                    positions = [rng.randrange(mode.n) for _ in range(rng.randint(1, 2))]
                    self.emit("inv", index=rng.choice(usable), pos=positions)
                else:
                    self.emit("hit", index=rng.choice(usable))
                slices += 1
            self.emit("capture")

    def random_items(self, count):
        rng = self.rng
        mode = self.mode
        for _ in range(count):
            st = self.builder.st
            usable = [i for i in self.written if i < (1 << st.width) and i < mode.depth]
            roll = rng.random()
            if not st.pattern_open and roll < 0.15:
                self.emit("write", index=rng.randrange(mode.depth + 2) % 256, data=rng.getrandbits(mode.n))
            elif roll < 0.25:
                if rng.random() < 0.3:
                    code = 7 if rng.random() < 0.1 else rng.randrange(7)
                    self.emit("start", format=1, channels_code=rng.randrange(16), width_code=code)
                else:
                    self.emit("start")
            elif roll < 0.33:
                self.emit("capture")
            elif roll < 0.37:
                kind = rng.randrange(4)
                index = rng.choice(usable) if usable and rng.random() < 0.8 else 255
                if kind == 1 and index < mode.depth and index not in self.written:
                    kind = 0
                self.emit("mask", mask_kind=kind, index=index, chain=rng.randrange(min(mode.n + 2, 1 << mode.m)))
            elif roll < 0.39:
                self.emit("reserved", opcode=rng.randrange(5, 8))
            elif roll < 0.49:
                self.emit("repeat", run=rng.randrange(40) if rng.random() < 0.9 else 255)
            elif roll < 0.55:
                self.emit("literal", data=rng.getrandbits(mode.n))
            else:
                if usable and rng.random() < 0.95:
                    index = rng.choice(usable)
                elif mode.depth < (1 << st.width):
                    index = rng.randrange(mode.depth, 1 << st.width)
                else:
                    self.emit("literal", data=rng.getrandbits(mode.n))
                    continue
                if rng.random() < 0.3:
                    positions = [rng.randrange(mode.n + 1) for _ in range(rng.randint(1, 2))]
                    self.emit("inv", index=index, pos=positions)
                else:
                    self.emit("hit", index=index)


def expand_faults(case, rng):
    x = []
    stuck = {}
    flips = []
    items = []
    for fault in case.get("chains", []):
        if "x" in fault:
            x.append(fault["x"])
            items.append((1, 0, 0, fault["x"]))
        elif "stuck" in fault:
            stuck[fault["stuck"]] = fault["value"]
            items.append((3 if fault["value"] else 2, 0, 0, fault["stuck"]))
        elif "flip" in fault:
            flips.append((fault["pattern"], fault["cycle"], fault["flip"]))
        elif "flip_every" in fault:
            period = fault["flip_every"]
            pool = fault.get("chains")
            for pattern in range(fault["patterns"]):
                for cycle in range(fault.get("offset", 0), fault["length"], period):
                    chains = set()
                    while len(chains) < fault.get("count", 1):
                        chains.add(rng.choice(pool) if pool else rng.randrange(fault.get("n", 32)))
                    for chain in sorted(chains):
                        flips.append((pattern, cycle, chain))
        else:
            raise ValueError("unknown chain fault")
    for pattern, cycle, chain in flips:
        items.append((4, pattern, cycle, chain))
    return Faults(x, stuck, flips), items


def fill_expected(plans, words):
    for index, plan in enumerate(plans):
        for position, slot in plan.slots.items():
            if slot in plan.fixed:
                continue
            value = words.get((index, slot), 0)
            plan.bits[position : position + 2 * plan.mode.m] = field_bits(value, 2 * plan.mode.m)


def check_records(model, m):
    if not model.pushes:
        return
    galois_check = gf.galois_check(m)
    field = model.field
    for push in model.pushes:
        kind, a, b = push["record"]
        s1, s3 = field.split(push["diff"])
        named = galois_check.locate(s1, s3)
        if kind in (1, 2):
            chains = (a,) if kind == 1 else (a, b)
            if named != chains:
                raise ModelError("record %s at p%d k%d, galois names %s" % (chains, push["pattern"], push["unload"], named))
        elif named is not None and all(chain < push["n"] for chain in named):
            raise ModelError("more-than-two record where galois names %s" % (named,))
        failing = push["failing"]
        if failing is not None:
            chains = tuple(j for j in range(failing.bit_length()) if (failing >> j) & 1)
            syndrome = 0
            for chain in chains:
                syndrome ^= galois_check.columns[chain]
            if syndrome != push["diff"]:
                raise ModelError("difference 0x%x, syndrome of chains %s is 0x%x" % (push["diff"], chains, syndrome))
            if 1 <= len(chains) <= 2:
                expect_kind = len(chains)
                got = (a,) if kind == 1 else (a, b)
                if kind != expect_kind or got != chains:
                    raise ModelError("chains %s failed, record names %s" % (chains, push["record"]))


def predict_overflow(model, drain):
    """0 when no syndrome can be dropped under any decoder latency, else None."""
    pushes = [push["cycle"] for push in model.pushes]
    if drain != 1 and len(pushes) > 64:
        return None
    taken = []
    last = -(10**9)
    for cycle in pushes:
        # pessimistic decoder: 16 clocks late, then one syndrome per eight clocks
        last = max(cycle + 16, last + 8)
        taken.append(last)
    for i, cycle in enumerate(pushes):
        waiting = sum(1 for j in range(i) if taken[j] >= cycle)
        if waiting >= 30:
            return None
    return 0


def measured_rates(model):
    rates = []
    for cycles in model.pattern_hits.values():
        if len(cycles) > 1:
            rates.append((len(cycles) - 1) / (cycles[-1] - cycles[0]))
    return rates


def find_straddles(model):
    found = []
    for stream, cycle, position, samples in model.format_changes:
        nxt = model.next_item.get((stream, position))
        if nxt is None:
            continue
        first, last = position, position + nxt - 1
        first_cycle = next(c for c, lo, hi in samples if lo <= first < hi)
        last_cycle = next((c for c, lo, hi in samples if lo <= last < hi), None)
        if first_cycle <= cycle and (last_cycle is None or last_cycle > cycle):
            found.append((stream, cycle, position))
    return found


def generate(case, folder):
    m = case["m"]
    latency = case.get("latency", 2)
    drain = case.get("drain", 0)
    builder = CaseBuilder(case)
    capture = occ_capture.from_case(case, (1 << m) - 1)
    if capture is not None:
        for spec in case["streams"]:
            if spec["mode"].get("window") == "bound":
                spec["mode"]["window"] = capture.window_bound(spec["mode"]["l"] * spec["mode"].get("cadence", 1))
    plans = [builder.stream(spec) for spec in case["streams"]]
    faults, chain_items = expand_faults(case, random.Random(case.get("seed", 1) + 7))
    if capture is not None and capture.cond_chain is not None:
        for pattern, cycle, chain in faults.flip_list:
            if chain == capture.cond_chain and cycle >= min(p.mode.length for p in plans) - occ_capture.COND_CELLS:
                raise ModelError("flip of chain %d cycle %d lands in the condition chain" % (chain, cycle))

    first = Codec(m, plans, faults, latency, drain, log=False, final=False, capture=capture).run()
    fill_expected(plans, first.slot_words)
    model = Codec(m, plans, faults, latency, drain, capture=capture).run()
    if [s["cycle"] for s in first.shifts] != [s["cycle"] for s in model.shifts]:
        raise ModelError("expected-word values changed the schedule")
    check_records(model, m)
    named = set()
    for push in model.pushes:
        key = (push["pattern"], push["unload"])
        if key in named:
            raise ModelError("two records for pattern %d cycle %d" % key)
        named.add(key)

    overflow = predict_overflow(model, drain)
    expect = case.get("expect", {})
    report = []

    # EXPECTATIONS
    if "err" in expect:
        want = sorted(expect["err"])
        if sorted(model.error_names()) != want:
            raise ModelError("ERR %s, case expects %s" % (model.error_names(), want))
    if "min_rate" in expect:
        rates = measured_rates(model)
        if not rates:
            raise ModelError("no run of hits to measure")
        low = min(rates)
        report.append("plain-hit rate %.4f slices per clock (minimum over %d patterns)" % (low, len(rates)))
        print("%s: plain-hit rate %.4f slices per clock" % (case.get("name", "case"), low))
        if low < expect["min_rate"]:
            raise ModelError("plain-hit rate %.4f below %.4f" % (low, expect["min_rate"]))
    if "diffs" in expect:
        got = [list(model.field.split(push["diff"])) for push in model.pushes]
        if got != expect["diffs"]:
            raise ModelError("differences %s, case expects %s" % (got, expect["diffs"]))
    if "records" in expect:
        got = [list(push["record"]) for push in model.pushes]
        if got != expect["records"]:
            raise ModelError("records %s, case expects %s" % (got, expect["records"]))
    if expect.get("straddle"):
        straddles = find_straddles(model)
        if not straddles:
            raise ModelError("no codeword straddles a channel-count change")
        report.append("straddling codewords after format changes at %s" % straddles)
    if "funnel_at_stop" in expect:
        held = [info.get("funnel_at_last_sample", 0) for info in model.stream_info]
        report.append("funnel holds %s bits when tst_en falls" % held)
        if min(held) < expect["funnel_at_stop"]:
            raise ModelError("funnel holds only %s bits when tst_en falls" % held)
    if expect.get("log_full"):
        # the log stays full once 64 records are in, so every later push waits in the queue
        if drain or len(model.pushes) <= LOG_DEPTH + SYND_DEPTH + DIAG_INTERVAL:
            raise ModelError("%d failing cycles cannot fill the log and the queue together" % len(model.pushes))
        report.append("%d failing cycles, log drained after the run" % len(model.pushes))
    if "late_captures" in expect:
        late = sum(1 for _, _, flag in model.captures if flag)
        report.append("%d of %d capture handshakes miss the window" % (late, len(model.captures)))
        if late != expect["late_captures"]:
            raise ModelError("%d late captures, case expects %d" % (late, expect["late_captures"]))
    if expect.get("overflow") == "zero" and overflow != 0:
        raise ModelError("syndrome queue may overflow")
    if expect.get("overflow") == "sum" and overflow == 0:
        raise ModelError("case meant to exceed the record rate never can")

    if capture is not None:
        begins = [begin for begin, _, _ in model.captures]
        needed = capture.window_needed(begins)
        for plan in plans:
            if plan.mode.window < needed:
                raise ModelError("window %d is below %d, the clock controller's bound" % (plan.mode.window, needed))
        report.append("clock controller: window needed %d, pulses per capture %s" % (needed, model.capture_pulses))

    write_files(folder, case, model, plans, chain_items, overflow, latency, drain, report)
    if capture is not None:
        capture.write_files(folder, model.capture_pulses, begins)
    return model


def hexline(value, bits):
    return "%0*x" % ((bits + 3) // 4, value)


def write_files(folder, case, model, plans, chain_items, overflow, latency, drain, report):
    os.makedirs(folder, exist_ok=True)
    m = model.m
    cycles = model.cycles_run + 16
    if model.pushes:
        cycles = max(cycles, model.pushes[-1]["cycle"] + 8 * min(len(model.pushes), 96) + TRACE_TAIL)

    # TRACE
    lines = []
    for t in range(cycles):
        tst_in = model.tst_in[t] if t < len(model.tst_in) else 0
        tst_en = model.tst_en[t] if t < len(model.tst_en) else 0
        ready = model.ready[t] if t < len(model.ready) else 0
        check = 1
        value = tst_in | (tst_en << 16) | (ready << 17)
        if t in model.shift_at:
            value |= 1 << 18
        if t in model.word_at:
            word = model.word_at[t]
            value |= 1 << 19
            if word is None:
                check = 0
            else:
                value |= word << 20
        value |= check << 38
        if t < len(model.mode_write) and model.mode_write[t]:
            value |= 1 << 39
        lines.append(hexline(value, 64))
    write_lines(folder, "trace.hex", lines)

    width = 512 if m == 9 else 16
    write_lines(folder, "scan_in.hex", [hexline(s["data"], width) for s in model.shifts])
    write_lines(folder, "records.hex", [hexline(r, 64) for r in model.records])

    modes = []
    for plan in plans:
        mode0, mode1, mode2 = plan.mode.registers()
        modes.append(hexline((mode2 << 64) | (mode1 << 32) | mode0, 96))
    write_lines(folder, "modes.hex", modes)

    chains = []
    for kind, pattern, cycle, chain in chain_items:
        chains.append(hexline((kind << 60) | (pattern << 22) | (cycle << 9) | chain, 64))
    chains.append(hexline(0, 64))
    write_lines(folder, "chains.hex", chains)

    summary = [
        cycles,
        len(model.shifts),
        len(model.records),
        model.err,
        0xFFFFFFFF if overflow is None else overflow,
        len(model.pushes),
        latency,
        drain,
        len(plans),
    ]
    write_lines(folder, "summary.hex", [hexline(v, 32) for v in summary])

    # EVENTS
    with open(os.path.join(folder, "events.txt"), "w") as handle:
        handle.write("case %s, M = %d, seed %d\n" % (case.get("name", "?"), m, case.get("seed", 1)))
        handle.write("generated by dv/model/gd_gen.py from the case file; do not edit\n\n")
        for index, plan in enumerate(plans):
            info = model.stream_info[index]
            handle.write(
                "stream %d: %s, %d bits, opens %d, closes %d, padding %d bits\n"
                % (index, plan.mode.describe(), len(plan.bits), info["open"], info.get("close", -1), info.get("padding", 0))
            )
        handle.write(
            "shifts %d, words %d, patterns %d, compared failing cycles %d, records %d\n"
            % (len(model.shifts), len(model.word_at), model.patterns, len(model.pushes), len(model.records))
        )
        handle.write("ERR 0x%02x (%s), OVERFLOW %s\n" % (model.err, ",".join(model.error_names()) or "none",
                                                         "sum rule" if overflow is None else overflow))
        for line in report:
            handle.write(line + "\n")
        handle.write("\nrecords in log order (cycle of the push, pattern, unload cycle, S1, S3, kind, a, b)\n")
        for push in model.pushes:
            s1, s3 = model.field.split(push["diff"])
            kind, a, b = push["record"]
            handle.write(
                "  %7d p%d k%d S1=0x%x S3=0x%x kind %d a %d b %d\n"
                % (push["cycle"], push["pattern"], push["unload"], s1, s3, kind, a, b)
            )
        handle.write("\ncycle    event (a shift decided in cycle s drives scan_in in s + 1, its word leaves in s + 4)\n")
        for line in model.events:
            handle.write(line + "\n")


def write_lines(folder, name, lines):
    with open(os.path.join(folder, name), "w") as handle:
        for line in lines:
            handle.write(line + "\n")


def main():
    parser = argparse.ArgumentParser(description="GD codec vector generator")
    parser.add_argument("case", nargs="+")
    parser.add_argument("-o", "--output", required=True, help="vector folder; with several cases, their parent")
    args = parser.parse_args()
    failed = 0
    for path in args.case:
        with open(path) as handle:
            case = json.load(handle)
        case.setdefault("name", os.path.splitext(os.path.basename(path))[0])
        folder = args.output if len(args.case) == 1 else os.path.join(args.output, case["name"])
        try:
            model = generate(case, folder)
        except (ModelError, ValueError) as error:
            print("%s: FAIL %s" % (case["name"], error))
            failed += 1
            continue
        print(
            "%s: %d cycles, %d shifts, %d records, ERR 0x%02x"
            % (case["name"], model.cycles_run, len(model.shifts), len(model.records), model.err)
        )
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
