#!/usr/bin/env python3
import argparse
import copy
import json
import math
import os
import random
import sys

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

from model import occ  # noqa: E402
from model.occ import ModelError, Pins  # noqa: E402

CASE_KEYS = {"name", "ndom", "seed", "test_mode", "clocks", "start_reset", "steps", "tail", "description"}
CLOCK_KEYS = {"period_ps", "first_edge_ps", "stops", "draw"}
DRAWS = {
    "fast": (1000, 2500),
    "slow": (3500, 10000),
    "near": (2700, 2860),
    "any": (1000, 10000),
}
STEP_KEYS = {
    "idle": {"cycles"},
    "pins": {"cycles", "req", "shift", "si"},
    "write": {"reg", "addr", "data", "strb"},
    "read": {"reg", "addr"},
    "shift": {"count", "si"},
    "capture": {"drop_after_ack", "withdraw_after", "withdraw_at", "shift_at", "apb", "timeout"},
    "reset": {"pin", "cycles", "shift", "shift_at", "si", "test_mode", "req", "apb"},
    "reset_at": {"pin", "cycles", "domain", "slot", "phase", "drop_after_ack", "hold_req", "apb", "timeout"},
    "test_mode": {"value"},
    "stop_clock": {"domain", "at", "slot", "edges", "level", "for_ps"},
    "random": {"count"},
}
RESET_PINS = {"rst_n": ("rst_n",), "presetn": ("presetn",), "both": ("rst_n", "presetn")}
RANDOM_WRITES = ("CTRL", "DOMAIN", "COND", "SETTLE", "IRQ_EN", "ERR")
TIMEOUT = 3000
TAIL = 16


class CaseError(Exception):
    pass


def draw_clock(spec, rng):
    unknown = set(spec) - CLOCK_KEYS
    if unknown:
        raise CaseError(f"unknown clock key {sorted(unknown)}")
    if "draw" in spec:
        if spec["draw"] not in DRAWS:
            raise CaseError(f"unknown draw {spec['draw']}")
        low, high = DRAWS[spec["draw"]]
        while True:
            period = rng.randrange(low, high + 1, 20)
            if period != occ.CLK_PERIOD:
                break
        first = rng.randrange(occ.EDGE_OFFSET, period, 10)
    else:
        period = spec["period_ps"]
        first = spec["first_edge_ps"]
    return occ.Clock(period, first, spec.get("stops", []))


def address_of(step):
    if "addr" in step:
        return step["addr"]
    reg = step["reg"]
    if isinstance(reg, int):
        return reg
    if reg not in occ.REGS:
        raise CaseError(f"unknown register {reg}")
    return occ.REGS[reg]


class Writer:
    def __init__(self, case):
        unknown = set(case) - CASE_KEYS
        if unknown:
            raise CaseError(f"unknown case key {sorted(unknown)}")
        self.name = case["name"]
        self.ndom = case["ndom"]
        if self.ndom not in (2, 4):
            raise CaseError(f"ndom {self.ndom}")
        self.rng = random.Random(case.get("seed", 0))
        if len(case["clocks"]) != self.ndom:
            raise CaseError(f"{len(case['clocks'])} clocks for {self.ndom} domains")
        clocks = [draw_clock(spec, self.rng) for spec in case["clocks"]]
        self.model = occ.Occ(self.ndom, clocks)
        self.test_mode = case.get("test_mode", 1)
        self.rows = []
        self.steps = case["steps"]
        self.tail = case.get("tail", TAIL)
        slowest = max(clock.period for clock in clocks)
        latest = max(clock.next_time for clock in clocks)
        default = max(6, math.ceil((latest + 5 * slowest - occ.CLK_START) / occ.CLK_PERIOD) + 2)
        self.start_reset = case.get("start_reset", default)

    @property
    def t(self):
        return self.model.t

    def drive(self, **levels):
        pins = Pins(test_mode=self.test_mode, **levels)
        outputs = self.model.step(pins)
        self.rows.append((pins, outputs))
        return outputs

    # APB
    def apb_schedule(self, items):
        schedule = {}
        for item in items or []:
            unknown = set(item) - {"at", "reg", "addr", "data", "strb"}
            if unknown:
                raise CaseError(f"unknown apb key {sorted(unknown)}")
            setup = item["at"]
            levels = {"psel": 1, "paddr": address_of(item)}
            if "data" in item:
                levels.update(pwrite=1, pwdata=item["data"] & 0xFFFFFFFF, pstrb=item.get("strb", 15))
            for offset, enable in ((setup, 0), (setup + 1, 1)):
                if offset in schedule:
                    raise CaseError(f"apb transfers overlap at offset {offset}")
                schedule[offset] = dict(levels, penable=enable)
        return schedule

    # STEPS
    def run(self):
        for _ in range(self.start_reset):
            self.drive(rst_n=0, presetn=0)
        self.check_reset_edges(0, self.start_reset, initial=True)
        for step in self.steps:
            self.run_step(step)
        for _ in range(self.tail):
            self.drive()
        model = self.model
        for d in range(self.ndom):
            if model.armed_stop[d] or model.reset_stop[d] or model.fire_stop[d]:
                raise CaseError(f"the stop armed for domain {d} never came")

    def run_step(self, step):
        op = step.get("op")
        if op not in STEP_KEYS:
            raise CaseError(f"unknown step {op}")
        unknown = set(step) - STEP_KEYS[op] - {"op"}
        if unknown:
            raise CaseError(f"unknown key {sorted(unknown)} in step {op}")
        getattr(self, "step_" + op)(step)

    def step_idle(self, step):
        for _ in range(step["cycles"]):
            self.drive()

    def step_pins(self, step):
        for _ in range(step["cycles"]):
            self.drive(req=step.get("req", 0), shift=step.get("shift", 0), si=step.get("si", 0))

    def step_write(self, step):
        if "data" not in step:
            raise CaseError("write without data")
        item = {key: value for key, value in step.items() if key != "op"}
        schedule = self.apb_schedule([dict(item, at=0)])
        for offset in range(2):
            self.drive(**schedule[offset])

    def step_read(self, step):
        schedule = self.apb_schedule([{"at": 0, "addr": address_of(step)}])
        for offset in range(2):
            self.drive(**schedule[offset])

    def si_bits(self, text, count):
        if text == "random":
            return [self.rng.randrange(2) for _ in range(count)]
        if not text or set(text) - {"0", "1"}:
            raise CaseError(f"bad si {text!r}")
        return [int(text[k % len(text)]) for k in range(count)]

    def step_shift(self, step):
        for bit in self.si_bits(step.get("si", "0"), step["count"]):
            self.drive(shift=1, si=bit)

    def wait_ack(self, start, offset, limit):
        acks = self.model.notes_of("ack", since=start)
        if acks:
            return acks[0][0]
        if offset > limit:
            raise CaseError(f"no acknowledge within {limit} cycles of cycle {start}")
        return None

    def step_capture(self, step):
        schedule = self.apb_schedule(step.get("apb"))
        shift_at = set(step.get("shift_at", []))
        limit = step.get("timeout", TIMEOUT)
        for offset in range(min(min(schedule, default=0), 0), 0):
            self.drive(**schedule.get(offset, {}))
        start = self.t
        offset = 0
        if "withdraw_after" in step and "withdraw_at" in step:
            raise CaseError("withdraw_after and withdraw_at together")
        if "withdraw_at" in step:
            high = self.withdraw_cycle(step["withdraw_at"], schedule, shift_at, limit) - start
            self.withdraw(high, schedule, shift_at)
            return
        if "withdraw_after" in step:
            self.withdraw(step["withdraw_after"], schedule, shift_at)
            return
        drop = step.get("drop_after_ack", 0)
        ack = None
        while True:
            if ack is None:
                ack = self.wait_ack(start, offset, limit)
            if ack is not None and self.t >= ack + 1 + drop:
                break
            self.drive(req=1, shift=int(offset in shift_at), **schedule.get(offset, {}))
            offset += 1
        self.drive(shift=int(offset in shift_at), **schedule.get(offset, {}))
        offset += 1
        while offset <= max(schedule, default=-1):
            self.drive(**schedule.get(offset, {}))
            offset += 1

    def withdraw(self, high, schedule, shift_at):
        for offset in range(high):
            self.drive(req=1, shift=int(offset in shift_at), **schedule.get(offset, {}))
        self.drive(shift=int(high in shift_at), **schedule.get(high, {}))

    def withdraw_cycle(self, relative, schedule, shift_at, limit):
        """Cycle A + relative, with A and r from a run of the capture on a copy of the model."""
        if relative > 0:
            raise CaseError(f"withdraw_at {relative} is after the acknowledge")
        saved = self.model, self.rows
        self.model = copy.deepcopy(self.model)
        self.rows = []
        start = self.t
        try:
            offset = 0
            while True:
                ack = self.wait_ack(start, offset, limit)
                if ack is not None:
                    break
                self.drive(req=1, shift=int(offset in shift_at), **schedule.get(offset, {}))
                offset += 1
            starts = self.model.notes_of("start", since=start)
        finally:
            self.model, self.rows = saved
        if not starts or starts[-1][0] >= ack + relative:
            raise CaseError(f"withdraw_at {relative} is not after the capture start")
        return ack + relative

    def check_reset_edges(self, first, last, initial=False):
        begin, end = occ.clk_edge(first), occ.clk_edge(last)
        if last - first < 4:
            raise CaseError(f"rst_n low for {last - first} cycles")
        for d, clock in enumerate(self.model.clocks):
            rises = [time for time, level in clock.transitions if level == 1 and begin <= time < end]
            if initial:
                rises = [time for time, level in clock.transitions if level == 1 and time < end]
            elif clock.stops_between(begin, end):
                continue
            if (initial or rises) and len(rises) < 4:
                raise CaseError(f"rst_n low for {len(rises)} edges of domain {d}")

    def step_reset(self, step):
        pins = RESET_PINS[step["pin"]]
        schedule = self.apb_schedule(step.get("apb"))
        bits = self.si_bits(step.get("si", "0"), step["cycles"])
        shift_at = set(step.get("shift_at", []))
        first = self.t
        if "test_mode" in step:
            if "rst_n" not in pins:
                raise CaseError("test_mode changes outside an rst_n reset")
            self.test_mode = step["test_mode"]
        for offset in range(step["cycles"]):
            levels = {pin: 0 for pin in pins}
            levels.update(schedule.get(offset, {}))
            shift = int(bool(step.get("shift", 0)) or offset in shift_at)
            self.drive(req=step.get("req", 0), shift=shift, si=bits[offset] * shift, **levels)
        if "rst_n" in pins:
            self.check_reset_edges(first, self.t)
        for offset in range(step["cycles"], max(schedule, default=-1) + 1):
            self.drive(**schedule.get(offset, {}))

    def slot_cycle(self, step, schedule):
        """Cycle in which the aimed slot starts, from a run of the capture on a copy of the model."""
        saved = self.model, self.rows
        self.model = copy.deepcopy(self.model)
        self.rows = []
        start = self.t
        domain, slot = step["domain"], step.get("slot", 0)
        limit = step.get("timeout", TIMEOUT)
        try:
            while True:
                hits = [cycle for cycle, data in self.model.notes_of("slot", since=start) if data == (domain, slot)]
                if hits:
                    return hits[0]
                if self.model.notes_of("ack", since=start) or self.t - start > limit:
                    raise CaseError(f"slot {slot} of domain {domain} does not come")
                self.drive(req=1, **schedule.get(self.t - start, {}))
        finally:
            self.model, self.rows = saved

    def step_reset_at(self, step):
        pins = RESET_PINS[step["pin"]]
        schedule = self.apb_schedule(step.get("apb"))
        low = self.slot_cycle(step, schedule) + step["phase"]
        start = self.t
        if low < start:
            raise CaseError(f"phase {step['phase']} falls before the step")
        ends = low + step["cycles"]
        control = "rst_n" in pins
        hold = step.get("hold_req", 0)
        drop = step.get("drop_after_ack", 0)
        offset = 0
        requesting = True
        ack = None
        while True:
            if requesting and (hold or not control) and ack is None:
                ack = self.wait_ack(start, offset, step.get("timeout", TIMEOUT))
            if ack is not None and self.t >= ack + 1 + drop:
                requesting = False
            if control and not hold and self.t >= low:
                requesting = False
            if self.t >= ends and not requesting and offset > max(schedule, default=-1):
                break
            levels = {pin: 0 for pin in pins} if low <= self.t < ends else {}
            levels.update(schedule.get(offset, {}))
            self.drive(req=int(requesting), **levels)
            offset += 1
        if control:
            self.check_reset_edges(low, ends)

    def step_test_mode(self, step):
        self.test_mode = step["value"]
        self.drive()

    def step_stop_clock(self, step):
        d = step["domain"]
        level = step.get("level", 1)
        delay = step.get("for_ps", "forever")
        if delay == "forever":
            delay = None
        elif delay % 10 or delay <= 0:
            raise CaseError(f"for_ps {delay} is not a positive multiple of 10")
        if step["at"] == "burst":
            self.model.arm_stop(d, step.get("slot", 1), level, delay)
            return
        if step["at"] == "reset":
            self.model.arm_reset_stop(d, level, delay)
            return
        if step["at"] == "fire":
            edges = step.get("edges", 1)
            if edges < 1:
                raise CaseError(f"edges {edges} after fire")
            self.model.arm_fire_stop(d, edges, level, delay)
            return
        if step["at"] < occ.clk_edge(self.t):
            raise CaseError(f"stop at {step['at']} ps is in the past")
        self.model.clocks[d].stop_after = (step["at"], level, delay)

    def step_random(self, step):
        rng = self.rng
        for _ in range(step["count"]):
            kind = rng.choice(("idle", "read", "write", "shift", "capture"))
            if kind == "idle":
                self.step_idle({"cycles": rng.randint(1, 20)})
            elif kind == "read":
                self.step_read({"addr": rng.randrange(0, 0x40, 4)})
            elif kind == "write":
                self.step_write({"reg": rng.choice(RANDOM_WRITES), "data": rng.getrandbits(32)})
            elif kind == "shift":
                self.step_shift({"count": rng.randint(1, 40), "si": "random"})
            else:
                self.step_capture({"drop_after_ack": rng.randint(0, 6)})

    # VECTOR FOLDER
    def write(self, folder):
        os.makedirs(folder, exist_ok=True)
        model = self.model
        cycles = len(self.rows)
        end = occ.clk_edge(cycles)

        def lines(name, items):
            with open(os.path.join(folder, name), "w") as handle:
                handle.write("".join(item + "\n" for item in items))

        lines("info.txt", [f"ndom {self.ndom}", f"cycles {cycles}", f"name {self.name}"])
        rows = []
        for pins, out in self.rows:
            rows.append(f"{pins.rst_n:x} {pins.presetn:x} {pins.test_mode:x} {pins.req:x} {pins.shift:x} "
                        f"{pins.si:x} {pins.psel:x} {pins.penable:x} {pins.pwrite:x} {pins.paddr:03x} "
                        f"{pins.pwdata:08x} {pins.pstrb:x} "
                        f"{out.mask:02x} {out.ack:x} {out.scan:x} {out.cond_so:x} {out.irq:x} "
                        f"{out.pslverr:x} {out.prdata:08x}")
        lines("cycles.hex", rows)
        for d, clock in enumerate(model.clocks):
            while clock.peek() < end:
                clock.advance()
            lines(f"dom{d}_in.txt", [f"{time} {level}" for time, level in clock.transitions if time < end])
            edges, skips = model.output_edges(d, end)
            items = [(time, f"{time}") for time in edges] + [(lo, f"skip {lo} {hi}") for lo, hi in skips]
            lines(f"dom{d}_out.txt", [text for _, text in sorted(items)])
        lines("events.txt", [f"{cycle} {text}" for cycle, text in model.events])

    def summary(self):
        model = self.model
        acks = len(model.notes_of("ack"))
        errors = len(model.notes_of("error"))
        return f"{len(self.rows)} cycles, {acks} captures, {errors} errors"


def build(case):
    writer = Writer(case)
    writer.run()
    return writer


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("cases", nargs="+")
    parser.add_argument("-o", "--out", required=True)
    args = parser.parse_args()
    failed = 0
    for path in args.cases:
        name = os.path.splitext(os.path.basename(path))[0]
        try:
            with open(path) as handle:
                case = json.load(handle)
            if case.get("name") != name:
                raise CaseError(f"name {case.get('name')} differs from the file name")
            writer = build(case)
            writer.write(os.path.join(args.out, name))
            print(f"{name}: {writer.summary()}")
        except (CaseError, ModelError, KeyError, TypeError, ValueError) as error:
            print(f"{name}: FAIL {type(error).__name__} {error}")
            failed += 1
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
