from collections import deque

from . import gf
from .stream import ERR_ABORT, ERR_CAPTURE, ERR_NAMES, ERR_TRUNC, Structure, parse_codeword, read_field

CREDITS = 6
STORE_LATENCY = 4
OUTPUT_LATENCY = 4
FUNNEL = 64
SYND_DEPTH = 32
LOG_DEPTH = 64
DIAG_INTERVAL = 8

# Capture begun in cycle a: request a + 1, acknowledge a + 2 + latency, synchronized a + 4 + latency,
# request low a + 5 + latency, acknowledge low a + 6 + 2 latency, synchronized low a + 8 + 2 latency.
HANDSHAKE = 8


class ModelError(Exception):
    """A broken model invariant or a case whose outputs cannot be predicted."""


class StreamPlan:
    def __init__(self, mode, bits, slots, fixed, gap=2, stop_after=None, marks=None):
        self.mode = mode
        self.bits = list(bits)
        self.slots = dict(slots)
        self.fixed = dict(fixed)
        self.gap = gap
        self.stop_after = stop_after
        self.marks = marks or []


class Faults:
    def __init__(self, x=(), stuck=None, flips=()):
        self.x = 0
        for chain in x:
            self.x |= 1 << chain
        self.stuck0 = 0
        self.stuck1 = 0
        for chain, value in (stuck or {}).items():
            if value:
                self.stuck1 |= 1 << chain
            else:
                self.stuck0 |= 1 << chain
        self.flips = {}
        self.flip_list = list(flips)
        for pattern, cycle, chain in flips:
            key = (pattern, cycle)
            self.flips[key] = self.flips.get(key, 0) ^ (1 << chain)


def rotate_down(value, amount, n):
    # bit j takes bit (j + amount) mod n
    amount %= n
    full = (1 << n) - 1
    return ((value >> amount) | (value << (n - amount))) & full


def capture_response(loads, k, n):
    seven = 0
    for j in range(n):
        if (5 * j + 3 * k) % 7 == 0:
            seven |= 1 << j
    s = loads[k]
    return s ^ rotate_down(s, 1, n) ^ rotate_down(s, 3, n) ^ seven


class Entry:
    def __init__(self, command, arrival):
        self.command = command
        self.arrival = arrival
        self.op = command["op"]
        self.left = command.get("count", 0)
        self.data = command.get("data", 0)
        self.expected = command.get("expected")


class Codec:
    def __init__(self, m, streams, faults=None, latency=2, drain=0, max_cycles=400000, log=True, final=True,
                 capture=None):
        self.m = m
        self.field = gf.Field(m)
        self.streams = streams
        self.faults = faults or Faults()
        self.latency = latency
        self.drain = drain
        self.max_cycles = max_cycles
        self.log = log
        self.final = final
        self.slot_words = {}
        # Optional occ_capture.Capture: the response comes from the clock controller's pulses.
        self.capture = capture

    def event(self, t, text):
        if self.log:
            self.events.append("%7d  %s" % (t, text))

    # DICTIONARY STORE
    def resolve(self, command, mode):
        op = command["op"]
        full = (1 << mode.n) - 1
        if op == "write":
            self.dictionary[command["index"]] = command["data"] & full
            return
        if op == "slice":
            if command["source"] in ("hit", "inv"):
                index = command["index"]
                # Choice: an index at or above the depth gives an all-zero slice and drops its inversions.
                if index >= mode.depth:
                    data = 0
                else:
                    entry = self.dictionary[index]
                    if entry is None:
                        raise ModelError("hit of dictionary entry %d, never written" % index)
                    data = entry & full
                    for position in command["pos"]:
                        data ^= 1 << position
                command["data"] = data
            elif command["source"] == "flush":
                command["data"] = 0
        elif op == "mask":
            kind = command["mask"]
            if kind == "none":
                command["masked"] = 0
            elif kind == "all":
                command["masked"] = full
            elif kind == "dict":
                entry = self.dictionary[command["index"]]
                if entry is None:
                    raise ModelError("mask from dictionary entry %d, never written" % command["index"])
                command["masked"] = entry & full
            else:
                command["masked"] = full & ~(1 << command["chain"])

    # RUN
    def run(self):
        self.events = []
        self.dictionary = [None] * 256
        self.err = 0
        t_end = None

        # per-cycle outputs
        self.tst_in = []
        self.tst_en = []
        self.ready = []
        self.mode_write = []
        shift_at = {}
        self.word_at = {}
        self.shifts = []
        self.pushes = []
        self.stream_info = []
        self.captures = []
        self.capture_pulses = []
        self.format_changes = []
        self.next_item = {}
        self.samples = []
        samples = []

        # front end and tester
        stream_index = -1
        next_stream = 0
        rise = {0: self.streams[0].gap} if self.streams else {}
        mode_write_at = {}
        is_open = False
        armed = True
        stop = False
        st = None
        plan = None
        bits = []
        delivered = 0
        consumed = 0
        sent = 0
        tester_done = False
        channels = 0
        credits = CREDITS
        credit_return = False

        # sequencer
        queue = deque()
        since = 8
        cnt = 0
        pend = False
        pat_open = False
        prev = 0
        next_mask = 0
        unload = None
        loads = []
        capture = None
        capture_late = False
        counter = 0
        seq_idle = True
        last_shift = -100
        seq_mode = None
        pattern_hits = {}

        t = 0
        while True:
            if t > self.max_cycles:
                raise ModelError("run longer than %d cycles" % self.max_cycles)

            # TESTER
            en = 0
            drive = 0
            if next_stream < len(self.streams) and next_stream in rise and t >= rise[next_stream]:
                en = 1
            if is_open and not tester_done:
                en = 1
            ready = int(is_open and not stop and (delivered - consumed) + channels <= FUNNEL)
            sampled = False
            if ready and en:
                sampled = True
                limit = len(plan.bits) if plan.stop_after is None else min(plan.stop_after, len(plan.bits))
                for c in range(channels):
                    if sent + c < limit:
                        drive |= plan.bits[sent + c] << c
                sent += channels
                if sent >= limit:
                    tester_done = True
            self.tst_in.append(drive)
            self.tst_en.append(en)
            self.ready.append(ready)
            self.mode_write.append(0)

            # STREAM OPEN
            opening = False
            if not is_open and armed and en and seq_idle and last_shift < t - 4 and next_stream < len(self.streams):
                opening = True

            # DECODER
            issued = None
            used_credit = False
            closing_now = False
            if is_open:
                mode = plan.mode
                occ = delivered - consumed
                if st.closing and not st.payload:
                    issued = st.end_command()
                    closing_now = True
                    self.event(t, "decode end of stream command pad=%d flush=%d" % (issued["pad"], issued["flush"]))
                else:
                    if st.payload:
                        length = st.payload[0]["bits"]
                        item = None
                    else:
                        item, length = parse_codeword(bits, consumed, st)
                    if occ >= length:
                        clone = st.clone()
                        if item is None:
                            value = read_field(bits, consumed, length)
                            slot = self.slot_key(plan, stream_index, consumed)
                            commands = clone.take_chunk(value, slot)
                            text = "chunk %s %d bits 0x%x" % (st.payload[0]["role"], length, value)
                        else:
                            if "exp" in item:
                                item["exp"] = (item["exp"], self.slot_key(plan, stream_index, item["exp_pos"]))
                            commands = clone.take_header(item)
                            text = "codeword %s" % describe_item(item)
                        # Choice: a dictionary write needs no credit, because it never enters the slice queue.
                        needs = any(c["op"] not in ("write", "end") for c in commands)
                        if len(commands) > 1:
                            raise ModelError("two commands from one item")
                        if not needs or credits > 0 or credit_return:
                            if consumed + length > delivered:
                                raise ModelError("consumed a bit that was never sampled")
                            new_errors = clone.errors & ~st.errors
                            self.next_item[(stream_index, consumed)] = length
                            if item is not None and item["kind"] == "start" and clone.channels != st.channels:
                                self.format_changes.append((stream_index, t, consumed + length, samples))
                            st = clone
                            consumed += length
                            if commands:
                                issued = commands[0]
                                used_credit = needs
                            if new_errors:
                                text += " error " + ",".join(ERR_NAMES[b] for b in range(7) if (new_errors >> b) & 1)
                            self.event(t, "decode bits %d..%d %s" % (consumed - length, consumed - 1, text))
                    elif stop:
                        # Choice: with no pattern open and no unload pending the close still issues a plain
                        # end of stream, so the sequencer pops it and returns to idle.
                        trunc = occ > 0 or bool(st.payload)
                        if trunc:
                            st.errors |= 1 << ERR_TRUNC
                        issued = st.abort_command()
                        if issued["abort"]:
                            st.errors |= 1 << ERR_ABORT
                        closing_now = True
                        self.event(
                            t,
                            "decode abnormal close, funnel %d bits, truncated=%d aborted=%d" % (occ, trunc, issued["abort"]),
                        )
                        limit = len(plan.bits) if plan.stop_after is None else min(plan.stop_after, len(plan.bits))
                        if plan.stop_after is None and consumed < len(plan.bits):
                            raise ModelError("stream bits %d..%d never consumed" % (consumed, len(plan.bits) - 1))
                        self.stream_info[-1]["truncated_bits"] = max(0, limit - consumed)
                if issued is not None:
                    self.resolve(issued, mode)
                    if issued["op"] != "write":
                        queue.append(Entry(issued, t + STORE_LATENCY))
                    self.event(t, "issue %s" % describe_command(issued))

            # SEQUENCER
            shift = None
            popped = None
            mode_s = seq_mode
            if capture is not None:
                if t == capture:
                    number = counter
                    counter += 1
                    if len(loads) != mode_s.length:
                        raise ModelError("capture with %d loads" % len(loads))
                    unload = {"number": number, "loads": loads, "masked": next_mask, "n": mode_s.n}
                    if self.capture is not None:
                        rows, unknown, pulses = self.capture.apply(loads, None, mode_s.n, mode_s.length, number)
                        unload["responses"] = rows
                        unload["unknown"] = unknown
                        self.capture_pulses.append(pulses)
                    pend = True
                    pat_open = False
                    cnt = 0
                    loads = []
                    capture = None
                    popped = "capture"
                    queue.popleft()
                    if capture_late:
                        self.err |= 1 << ERR_CAPTURE
                    self.event(t, "sequencer capture pop, pattern %d%s" % (number, " late" if capture_late else ""))
            elif queue and queue[0].arrival <= t:
                entry = queue[0]
                op = entry.op
                can = since >= mode_s.cadence
                length = mode_s.length
                if op == "slice":
                    if can:
                        shift = (entry.data, entry.expected, entry.command["source"])
                        prev = entry.data
                        popped = op
                elif op == "repeat":
                    if can:
                        shift = (prev, entry.expected, "repeat")
                        entry.left -= 1
                        if entry.left == 0:
                            popped = op
                elif op == "start":
                    if entry.command["closes"] != pat_open:
                        raise ModelError("decoder and sequencer disagree on the open pattern")
                    if pat_open and cnt < length:
                        if can:
                            shift = (0, None, "pad")
                            if cnt + 1 == length:
                                popped = op
                    else:
                        popped = op
                elif op == "mask":
                    next_mask = entry.command["masked"]
                    popped = op
                elif op == "capture":
                    if cnt < length:
                        if can:
                            shift = (0, None, "pad")
                    else:
                        # Choice: the handshake completes in the cycle the synchronized acknowledge is first low.
                        complete = t + HANDSHAKE + 2 * self.latency
                        capture = max(t + mode_s.window, complete)
                        capture_late = complete > t + mode_s.window
                        self.captures.append((t, capture, capture_late))
                        self.event(t, "sequencer capture begins, request from %d, pop at %d" % (t + 1, capture))
                elif op == "end":
                    command = entry.command
                    if command["abort"]:
                        popped = op
                    elif command["pad"] and cnt < length:
                        if can:
                            shift = (0, None, "pad")
                            if cnt + 1 == length:
                                popped = op
                    elif command["flush"]:
                        if entry.left == 0:
                            entry.left = length
                        if can:
                            shift = (0, None, "flush")
                            entry.left -= 1
                            if entry.left == 0:
                                popped = op
                    else:
                        popped = op

            if shift is not None:
                data, expected, source = shift
                data &= (1 << mode_s.n) - 1
                record = {"cycle": t, "data": data, "source": source, "cnt": cnt, "unload": None}
                loads.append(data)
                if pend:
                    self.unload_shift(t, unload, cnt, expected, record)
                self.shifts.append(record)
                shift_at[t + 1] = data
                self.event(t, "shift %s cnt %d data 0x%x" % (source, cnt, data))
                cnt += 1
                last_shift = t
                if source in ("hit", "inv"):
                    pattern_hits.setdefault((stream_index, counter), []).append(t)

            # pop effects follow the shift of the same cycle
            if popped and popped != "capture":
                queue.popleft()
                if popped == "start":
                    if pat_open:
                        pend = False
                    pat_open = True
                    cnt = 0
                    prev = 0
                    next_mask = 0
                    loads = []
                elif popped == "end":
                    pend = False
                    pat_open = False
                    unload = None
                    seq_idle = True
                    cnt = 0
                self.event(t, "sequencer pop %s" % popped)

            # END OF CYCLE
            credit_next = popped is not None and popped != "end"
            credits = credits - int(used_credit) + int(credit_return)
            if credits < 0:
                raise ModelError("credit count below zero")
            credit_return = credit_next

            if is_open:
                if st.errors:
                    self.err |= st.errors
                    st.errors = 0
                if sampled:
                    samples.append((t, delivered, delivered + channels))
                    delivered += channels
                    if tester_done:
                        self.stream_info[-1]["funnel_at_last_sample"] = delivered - consumed
                    self.event(t, "sample %d bits 0x%x" % (channels, drive))
                channels = st.channels
                if not en:
                    stop = True
                if closing_now:
                    is_open = False
                    info = self.stream_info[-1]
                    info.update({"close": t, "consumed": consumed, "delivered": delivered})
                    self.check_bits(plan, consumed, delivered, info)
                    self.event(t, "stream %d closes" % stream_index)
                    if next_stream < len(self.streams):
                        rise[next_stream] = max(t + 2, mode_write_at[next_stream] + 8) + self.streams[next_stream].gap
            elif not en:
                armed = True

            if opening:
                stream_index = next_stream
                next_stream += 1
                plan = self.streams[stream_index]
                seq_mode = plan.mode
                st = Structure(plan.mode)
                is_open = True
                armed = False
                stop = False
                delivered = 0
                consumed = 0
                sent = 0
                # The decoder sees zeros past the point where the tester stops, as the codec does.
                bits = plan.bits if plan.stop_after is None else plan.bits[: plan.stop_after]
                samples = []
                self.samples.append(samples)
                tester_done = False
                channels = plan.mode.channels
                seq_idle = False
                self.stream_info.append({"open": t, "mode": plan.mode})
                self.event(t, "stream %d opens: %s" % (stream_index, plan.mode.describe()))
                if next_stream < len(self.streams):
                    mode_write_at[next_stream] = t + 1
                    rise.pop(next_stream, None)
            if t in [v for v in mode_write_at.values()]:
                self.mode_write[t] = 1

            if shift is not None:
                since = 1
            else:
                since = min(8, since + 1)

            done = next_stream >= len(self.streams) and not is_open and seq_idle and not queue
            if done and t_end is None:
                t_end = t
            if t_end is not None and t >= t_end + OUTPUT_LATENCY + 2:
                break
            t += 1

        self.cycles_run = t + 1
        self.shift_at = shift_at
        self.pattern_hits = pattern_hits
        self.patterns = counter
        self.records = self.diagnose_pushes()
        return self

    @staticmethod
    def slot_key(plan, stream_index, position):
        slot = plan.slots.get(position)
        if slot is None:
            return None
        return (stream_index, slot, slot in plan.fixed)

    def unload_shift(self, t, unload, k, expected, record):
        word, good, failing = self.observe(unload, k)
        record["unload"] = (unload["number"], k)
        record["word"] = word
        record["compare"] = expected is not None
        self.word_at[t + OUTPUT_LATENCY] = word
        text = "unload p%d k%d word %s" % (unload["number"], k, "x" if word is None else "0x%x" % word)
        if expected is not None:
            value, slot = expected
            if good is None:
                raise ModelError("compared shift sees an X source at cycle %d" % t)
            if slot is not None:
                self.slot_words[slot[:2]] = good
            diff = word ^ value
            text += " expected 0x%x diff 0x%x" % (value, diff)
            auto = self.final and slot is not None and not slot[2]
            if auto and diff != self.field.compact(failing):
                raise ModelError("difference is not the syndrome of the failing chains")
            if diff:
                self.pushes.append(
                    {
                        "cycle": t + OUTPUT_LATENCY,
                        "pattern": unload["number"],
                        "unload": k,
                        "diff": diff,
                        "n": unload["n"],
                        "failing": failing if auto else None,
                    }
                )
        self.event(t, text)

    def check_bits(self, plan, consumed, delivered, info):
        limit = len(plan.bits) if plan.stop_after is None else min(plan.stop_after, len(plan.bits))
        if consumed > limit:
            raise ModelError("consumed %d bits of a %d-bit stream" % (consumed, limit))
        if consumed < limit and plan.stop_after is None and not info.get("truncated_bits"):
            raise ModelError("stream bits %d..%d never consumed" % (consumed, limit - 1))
        info["padding"] = delivered - consumed

    # CHAINS AND COMPACTOR
    def observe(self, unload, k):
        n = unload["n"]
        full = (1 << n) - 1
        if "responses" in unload:
            good = unload["responses"][k]
            unknown = unload["unknown"][k] & full & ~unload["masked"]
            if unknown:
                raise ModelError("pattern %d unload cycle %d: chains 0x%x are unknown after the capture and not masked"
                                 % (unload["number"], k, unknown))
        else:
            good = capture_response(unload["loads"], k, n)
        faults = self.faults
        observed = (good & ~faults.stuck0) | faults.stuck1
        observed ^= faults.flips.get((unload["number"], k), 0)
        observed &= full
        unmasked = full & ~unload["masked"]
        failing = (observed ^ good) & unmasked
        # An X source on an unmasked chain leaves the word unknown, so its trace line is not checked.
        if faults.x & unmasked:
            return None, None, failing
        word = self.field.compact(observed & unmasked)
        good_word = self.field.compact(good & unmasked)
        return word, good_word, failing

    # DIAGNOSIS
    def diagnose_pushes(self):
        records = []
        for push in self.pushes:
            s1, s3 = self.field.split(push["diff"])
            kind, a, b = gf.diagnose(self.field, s1, s3, push["n"])
            push["record"] = (kind, a, b)
            head0 = (1 << 31) | (kind << 29) | (push["pattern"] & 0xFFFFF)
            head1 = (push["unload"] & 0x1FFF) | ((a & 0x1FF) << 13) | ((b & 0x1FF) << 22)
            records.append((head0 << 32) | head1)
        return records

    def error_names(self):
        return [ERR_NAMES[b] for b in range(7) if (self.err >> b) & 1]


def describe_item(item):
    fields = []
    for key in ("index", "pos", "run", "format", "channels_code", "width_code", "mask_kind", "chain", "opcode"):
        if key in item:
            fields.append("%s=%s" % (key, item[key]))
    if "exp" in item:
        fields.append("exp=0x%x" % item["exp"][0])
    return item["kind"] + " " + " ".join(fields)


def describe_command(command):
    op = command["op"]
    if op == "slice":
        text = "slice %s data 0x%x" % (command["source"], command.get("data", 0))
    elif op == "repeat":
        text = "repeat x%d" % command["count"]
    elif op == "start":
        text = "pattern start closes=%d" % command["closes"]
    elif op == "mask":
        text = "mask %s masked 0x%x" % (command["mask"], command.get("masked", 0))
    elif op == "write":
        text = "write index %d data 0x%x" % (command["index"], command["data"])
    elif op == "end":
        text = "end pad=%d flush=%d abort=%d" % (command["pad"], command["flush"], command["abort"])
    else:
        text = op
    if command.get("expected"):
        text += " expected 0x%x" % command["expected"][0]
    return text
