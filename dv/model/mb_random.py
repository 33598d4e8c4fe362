#!/usr/bin/env python3
import argparse
import json
import os
import random
import sys

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

from model import mbist  # noqa: E402

FULL_SHARE = 0.2
DRAFTS = 4
KINDS = {"plain": 3, "power_on": 1, "meet": 1}
OPS = ["r0", "r1", "w0", "w1"]
BACKGROUNDS = list(mbist.BG_NAMES)
LIVE_REGS = ["STATUS", "ERR", "IRQ_STATUS", "MODE", "SELECT", "MEM_REPAIR_ROWS", "MEM_REPAIR_COLS"]
IDLE_REGS = LIVE_REGS + ["ID", "IRQ_EN", "ELEM0", "MEM_RESULT", "MEM_FAILS", "MEM_FIRST", "MEM_SOL_ROWS"]


def case_name(seed, build):
    return f"rnd_{build[0]}_{seed}"


def subset(rng, items, least=1):
    count = rng.randint(least, len(items))
    return sorted(rng.sample(items, count))


class CaseWriter:
    """Draws one case description from its seed."""

    def __init__(self, seed, build=None, draft=0, kind=None):
        # The build and kind come from the seed alone, so a refused draft is drawn again as
        # the same kind and the refusals of each kind can be counted.
        pick = random.Random(f"{seed}/kind")
        drawn = "full" if pick.random() < FULL_SHARE else "reduced"
        self.kind = kind or pick.choices(list(KINDS), list(KINDS.values()))[0]
        self.seed = seed
        self.rng = random.Random(seed if draft == 0 else f"{seed}/{draft}")
        build = build or drawn
        self.build = build
        self.full = build == "full"
        self.nmem, self.addr_w = mbist.BUILDS[build]
        self.n = 1 << self.addr_w
        self.rows = self.n // 4
        self.memories = list(range(self.nmem))
        self.steps = []
        self.traffic_seed = 0

    # FAULTS
    def column(self):
        rng = self.rng
        roll = rng.random()
        if roll < 0.2:
            return rng.choice([36, 37])
        if roll < 0.23:
            return 38
        return rng.randrange(36)

    def address_pair(self):
        first = self.rng.randrange(self.n)
        second = self.rng.randrange(self.n - 1)
        return first, second + (second >= first)

    def fault(self, kind, decoder_sources, decoder_targets):
        rng = self.rng
        item = {"kind": kind}
        if kind in ("stuck_at", "transition", "retention"):
            item.update(a=rng.randrange(self.n), b=self.column())
        if kind in ("coupling_idempotent", "coupling_state"):
            a1, a2 = self.address_pair()
            item.update(a1=a1, b1=self.column(), a2=a2, b2=self.column())
        if kind == "address_decoder":
            # Chained decoder faults depend on the order in which they are listed, so each
            # source and target is used once and no target is also a source.
            free = [a for a in range(self.n) if a not in decoder_sources and a not in decoder_targets]
            if len(free) < 2:
                return None
            source, target = rng.sample(free, 2)
            decoder_sources.add(source)
            decoder_targets.add(target)
            item.update(a=source, a2=target)
        if kind == "stuck_column":
            item.update(b=self.column())
        if kind == "dead_row":
            item.update(r=rng.randrange(self.rows))
        if kind in ("transition", "coupling_idempotent"):
            item["edge"] = rng.choice(list(mbist.EDGES))
        if kind == "coupling_state":
            item["s"] = rng.randint(0, 1)
        if kind in ("stuck_at", "coupling_idempotent", "coupling_state", "stuck_column", "retention"):
            item["v"] = rng.randint(0, 1)
        if kind == "retention":
            item["t"] = rng.randint(1000, 40000) if self.full else rng.randint(16, 3000)
        return item

    def faults(self):
        rng = self.rng
        faults = {}
        for k in self.memories:
            roll = rng.random()
            count = 0 if roll < 0.3 else 1 if roll < 0.65 else 2 if roll < 0.85 else rng.randint(3, 6)
            sources, targets = set(), set()
            items = [self.fault(rng.choice(list(mbist.FAULT_CODES)), sources, targets) for _ in range(count)]
            items = [item for item in items if item]
            if items:
                faults[str(k)] = items
        return faults

    # PROGRAM
    def element(self, first_write=False):
        rng = self.rng
        count = rng.randint(1, 3 if self.full else 6)
        ops = [rng.choice(OPS) for _ in range(count)]
        if first_write:
            ops[0] = rng.choice(["w0", "w1"])
        return f"{rng.choice(['up', 'down'])} {' '.join(ops)}"

    def pause(self):
        rng = self.rng
        exponent = rng.randint(0, 8) if rng.random() < 0.85 else rng.randint(9, 12)
        return f"pause {exponent}"

    def table(self, through_repair):
        """User table whose first march element writes before it reads when a verify pass will run,
        because the spare rows hold undefined data until written."""
        rng = self.rng
        if self.full:
            length = rng.randint(1, 3)
        else:
            length = rng.randint(1, 16) if rng.random() < 0.15 else rng.randint(1, 6)
        entries = []
        march = False
        for _ in range(length):
            if rng.random() < 0.2:
                entries.append(self.pause())
            else:
                entries.append(self.element(through_repair and not march))
                march = True
        if not march:
            entries.append(self.element(through_repair))
            entries = entries[-mbist.ELEMS:]
        if len(entries) < mbist.ELEMS and rng.random() < 0.1:
            entries += ["end", self.element(), rng.choice([3, 57, 2 | 25 << 3])]
        return entries[:mbist.ELEMS]

    def program_error(self, step):
        rng = self.rng
        choice = rng.randrange(8)
        if choice == 0:
            step["mode_value"] = 0x113 | rng.randint(1, 15) << 8
        elif choice == 1:
            step["select_value"] = 0
        elif choice == 2:
            step["backgrounds"] = []
        elif choice == 3:
            step["table"] = rng.choice([["end"], [self.pause()], [self.pause(), self.pause()]])
        else:
            bad = {4: 3, 5: mbist.KIND_MARCH, 6: mbist.KIND_MARCH | 7 << 3 | rng.getrandbits(12) << 6,
                   7: mbist.KIND_PAUSE | rng.randint(25, 31) << 3}[choice]
            step["table"] = [self.element()] * rng.randint(0, 2) + [bad, self.element()]
        return step

    # RUN LENGTH
    def run_length(self, step):
        """Cycles from the start to the natural end of the run."""
        table = step.get("table", "builtin")
        table = mbist.MARCH_C_MINUS if table == "builtin" else mbist.parse_table(table)
        entries = mbist.program_entries(table)
        backgrounds = [mbist.BG_NAMES[name] for name in step["backgrounds"]]
        length = mbist.pass_length(entries, backgrounds, self.n)
        end = 2 + length - 1 + mbist.DRAIN
        if step["mode"] == "repair":
            end += mbist.PASS_GAP + length - 1 + mbist.DRAIN
        return end

    def after_run_cycles(self):
        config = 2 * (2 + mbist.ELEMS)
        reads = len(mbist.AFTER_RUN) + self.nmem * len(mbist.MEM_OFFSETS)
        return config + 2 * reads + 4

    # STIMULUS
    def traffic(self, memory, at, in_run=False):
        rng = self.rng
        self.traffic_seed += 1
        spec = {"memory": memory, "at": at, "seed": self.seed * 100 + self.traffic_seed,
                "spacing": rng.randint(1, 4)}
        if in_run and rng.random() < 0.1:
            spec["addresses"] = "all" if not self.full else "random"
        if spec.get("addresses") != "all":
            spec["count"] = rng.randint(1, min(24, self.n))
        if rng.random() < 0.1:
            spec["reads"] = False
        return spec

    def writes_end(self, spec):
        """Step cycle after the last write of a traffic spec."""
        count = self.n if spec.get("addresses") == "all" else spec["count"]
        return spec["at"] + count * spec["spacing"]

    def apb_free(self, taken, cycle):
        return all(abs(cycle - other) >= 2 for other in taken)

    def reads(self, cycles, names=("STATUS",)):
        reads, taken = [], []
        for at in sorted(cycles):
            if at >= 1 and self.apb_free(taken, at):
                taken.append(at)
                reads.append({"at": at, "reg": self.rng.choice(names), "memory": self.rng.choice(self.memories)})
        return reads

    def run_config(self, loaded):
        rng = self.rng
        mode = rng.choices(["test", "repair", "verify"], [3, 5, 2])[0]
        if loaded and rng.random() < 0.5:
            mode = "verify"
        step = {"do": "run", "mode": mode}
        if rng.random() < 0.4:
            step["fast_row"] = True
        if mode == "repair" and rng.random() < 0.4:
            step["fresh"] = True
        if self.full:
            step["backgrounds"] = rng.sample(BACKGROUNDS, 1 if rng.random() < 0.8 else 2)
        else:
            step["backgrounds"] = subset(rng, BACKGROUNDS)
        step["backgrounds"] = [name for name in BACKGROUNDS if name in step["backgrounds"]]
        if loaded and rng.random() < 0.7:
            step["select"] = sorted(set(loaded) | set(rng.sample(self.memories, rng.randint(0, 1))))
        else:
            step["select"] = subset(rng, self.memories)
        if rng.random() < (0.3 if self.full else 0.6):
            step["table"] = self.table(mode != "test")
        return step

    def run_step(self, loaded, hold_next=False):
        rng = self.rng
        step = self.run_config(loaded)
        if rng.random() < 0.06:
            return self.program_error(step), None, False

        length = self.run_length(step)
        taken = [0]
        cut = rng.random()
        reset = None
        held = False
        if cut < 0.18:
            abort = rng.randint(2, length + 12)
            step["abort"] = abort
            taken.append(abort)
        elif cut < 0.33:
            pin = rng.choices(["rst_n", "presetn", "both"], [2, 1, 1])[0]
            at = rng.randint(-2, length + 8) if rng.random() < 0.9 else rng.randint(-2, 2)
            cycles = rng.randint(3, 40)
            # A functional reset that outlasts the result reads and the next configuration lets
            # the next run start in the first cycle after it.
            if pin == "rst_n" and at < length - 20 and hold_next and rng.random() < 0.7:
                cycles = self.after_run_cycles() + rng.randint(16, 80)
                held = True
            reset = {"pin": pin, "at": at, "cycles": cycles}
            step["reset"] = reset
        if held:
            return step, reset, True

        unselected = [k for k in self.memories if k not in step["select"]]
        traffic = []
        if not (reset and reset["pin"] == "both"):
            for k in unselected:
                if rng.random() < 0.6:
                    traffic.append(self.traffic(k, rng.randint(0, length), True))
            if rng.random() < 0.06:
                traffic.append(self.traffic(rng.choice(step["select"]), rng.randint(0, length + 4)))
        # A write lost to a functional reset or dropped by the run can leave a spare-row word
        # unwritten, and a later read of it has no defined value. Such specs only write.
        for spec in traffic:
            end = self.writes_end(spec)
            lost = (reset and reset["pin"] == "rst_n" and reset["at"] + 3 <= end
                    and spec["at"] < reset["at"] + reset["cycles"] + 4)
            dropped = spec["memory"] in step["select"] and 2 * end - spec["at"] > length - 8
            if lost or dropped:
                spec["reads"] = False
        if traffic:
            step["traffic"] = traffic

        reads = []
        for _ in range(rng.randint(0, 3)):
            at = rng.randint(2, length + 10)
            if self.apb_free(taken, at):
                taken.append(at)
                reads.append({"at": at, "reg": rng.choice(LIVE_REGS), "memory": rng.choice(self.memories)})
        if reads:
            step["reads"] = sorted(reads, key=lambda read: read["at"])
        return step, reset, False

    def load_repair(self, memory, faults):
        """A repair aimed at the memory's faults, or a random one, and now and then a refused column write."""
        rng = self.rng
        rows, cols = [], []
        for item in faults.get(str(memory), []):
            if item["kind"] == "dead_row":
                rows.append(item["r"])
            elif item["kind"] == "stuck_column" and item["b"] <= mbist.COL_LAST:
                cols.append(item["b"])
            elif "a" in item and item["kind"] != "address_decoder":
                rows.append(item["a"] >> 2)
        if rng.random() < 0.3 or not rows + cols:
            rows = [rng.randrange(self.rows) for _ in range(rng.randint(0, 2))]
            cols = rng.sample(range(mbist.COL_LAST + 1), rng.randint(0, 2))
        rows = list(dict.fromkeys(rows))[:2]
        cols = list(dict.fromkeys(cols))[:2]
        step = {"do": "load_repair", "memory": memory, "rows": rows, "cols": cols}
        if rng.random() < 0.08:
            column = rng.randint(38, 63)
            if rng.random() < 0.5:
                step["cols_value"] = column | 0x80
            else:
                step["cols_value"] = (column & 31) * 0x101 | 0x8080
        return step

    def before_run(self, faults):
        """Repair loads, a reset and traffic ahead of a run, returns the memories loaded."""
        rng = self.rng
        steps = self.steps
        loaded = []
        if rng.random() < 0.3:
            loaded = subset(rng, self.memories)
            steps += [self.load_repair(k, faults) for k in loaded]
        if rng.random() < 0.12:
            cycles = rng.randint(3, 30)
            steps.append({"do": "reset", "pin": rng.choice(["rst_n", "presetn", "both"]), "cycles": cycles})
            steps.append({"do": "wait", "cycles": cycles + rng.randint(6, 20)})
        if rng.random() < 0.15:
            traffic = self.traffic(rng.choice(self.memories), 0)
            traffic["do"] = "traffic"
            if rng.random() < 0.3:
                # The reset falls after the writes, for the reason given in run_step.
                at = self.writes_end(traffic) + rng.randint(-3, 30)
                reset = {"pin": rng.choice(["rst_n", "presetn"]), "at": at, "cycles": rng.randint(3, 20)}
                traffic["reset"] = reset
            steps.append(traffic)
            if "reset" in traffic:
                steps.append({"do": "wait", "cycles": reset["at"] + reset["cycles"] + 8})
        return loaded

    # POWER-ON RUN
    def power_on(self):
        """Reset of both domains with mb_auto strapped high, and a reset of one domain before, in,
        at the end of or after the power-on run."""
        rng = self.rng
        cycles = rng.randint(3, 12)
        where = rng.choice(["before", "in", "in", "raw_end", "end", "none"])
        late = rng.random() < (0.5 if where == "before" else 0.2)
        auto = rng.randint(cycles + 3, cycles + 60) if late else rng.randint(0, cycles + 2)
        start = max(cycles + 3, auto)
        raw_end = start + self.run_length({"mode": "test", "backgrounds": BACKGROUNDS})
        end = start + self.run_length({"mode": "repair", "backgrounds": BACKGROUNDS})
        step = {"do": "power_on", "auto_at": auto, "reset": [{"pin": "both", "at": 0, "cycles": cycles}]}
        marks = [start - 1, start + 1, end - 1, end + 1]
        if where != "none":
            # The script drives pin levels, so a pulse that overlaps another of the same pin would
            # be ended by the other's release. The pin goes high for a cycle after the first pulse.
            first = {"before": rng.randint(cycles + 4, start + 1), "in": rng.randint(start + 2, end - 9),
                     "raw_end": raw_end + rng.randint(-6, 4), "end": end + rng.randint(-8, 3)}[where]
            length = rng.randint(3, 30)
            step["reset"].append({"pin": rng.choice(["rst_n", "presetn"]), "at": first - 3, "cycles": length})
            marks += [first - 1, first + 1, first + 7, first + length, first + length + 2]
        step["reads"] = self.reads(marks, ["STATUS", "STATUS", "MEM_REPAIR_ROWS", "MEM_REPAIR_COLS"])
        self.steps.append(step)
        if rng.random() < 0.5:
            length = rng.randint(3, 30)
            self.steps.append({"do": "reset", "pin": rng.choice(["rst_n", "presetn"]), "cycles": length,
                               "reads": self.reads([length + 1, length + 4])})
            self.steps.append({"do": "wait", "cycles": length + rng.randint(6, 20)})

    # RESETS THAT MEET
    def pulse_pair(self, first, meeting=False):
        """Pulses of both pins whose resets overlap by one or more cycles, or miss by one. The
        first of them, or with meeting the first cycle of both, is step cycle first. Returns them
        and the first cycle out of both."""
        rng = self.rng
        pins = rng.sample(["presetn", "rst_n"], 2)
        lengths = [rng.randint(3, 12), rng.randint(3, 12)]
        overlap = rng.choice([0, 1, 1, 2, lengths[0], rng.randint(1, lengths[0])])
        second = first + lengths[0] - overlap
        if meeting and overlap:
            first, second = first - lengths[0] + overlap, first
        pulses = [{"pin": pins[0], "at": first - 3, "cycles": lengths[0]},
                  {"pin": pins[1], "at": second - 3, "cycles": lengths[1]}]
        return pulses, max(first + lengths[0], second + lengths[1])

    def after_meet(self, release):
        names = ["STATUS", "MEM_REPAIR_ROWS", "MEM_REPAIR_COLS"]
        count = self.rng.randint(1, 4)
        return self.reads([release - 2] + [release + 2 * i for i in range(count)], names)

    def meet(self, faults):
        """Resets that meet while no run is active and around the end of a software or power-on run."""
        rng = self.rng
        steps = self.steps
        power_on = {"mode": "repair", "backgrounds": BACKGROUNDS}
        # A power-on run clears the flag first, so that its setting can be seen. The full build
        # aborts it early to save time.
        step = {"do": "power_on", "auto_at": 0}
        if self.full or rng.random() < 0.5:
            last = 4000 if self.full else self.run_length({"mode": "test", "backgrounds": BACKGROUNDS}) - 12
            step["abort"] = rng.randint(2, last)
        steps.append(step)
        auto = rng.random() < 0.6
        if not auto:
            steps.append({"do": "auto", "level": 0})
        for _ in range(rng.randint(1, 3)):
            loaded = []
            if rng.random() < 0.8:
                loaded = subset(rng, self.memories)
                steps += [self.load_repair(k, faults) for k in loaded]
            where = rng.choice(["idle", "run", "power_on"] if auto else ["idle", "run"])
            if where == "idle":
                pulses, release = self.pulse_pair(rng.randint(3, 8))
                steps.append({"do": "reset", "pulses": pulses, "reads": self.after_meet(release)})
                steps.append({"do": "wait", "cycles": release + 8})
                continue
            if where == "run":
                step = self.run_config(loaded)
                end = self.run_length(step)
                resets = []
            else:
                cycles = rng.randint(3, 8)
                step = {"do": "reset"}
                end = cycles + 3 + self.run_length(power_on)
                resets = [{"pin": "both", "at": 0, "cycles": cycles}]
            near = rng.randint(-1, 2) if rng.random() < 0.5 else rng.randint(-8, 4)
            pulses, release = self.pulse_pair(end + near, rng.random() < 0.5)
            step["pulses" if where == "power_on" else "reset"] = resets + pulses
            step["reads"] = self.after_meet(release)
            steps.append(step)
            steps.append({"do": "wait", "cycles": max(release - end, 0) + 8})
        if not auto and rng.random() < 0.3:
            steps.append({"do": "power_on", "auto_at": 0})

    # CASE
    def case(self):
        rng = self.rng
        faults = self.faults()
        data = {"name": case_name(self.seed, self.build), "build": self.build, "seed": self.seed,
                "description": f"random {self.kind.replace('_', '-')} case of seed {self.seed}"}
        if rng.random() < 0.3:
            data["fill"] = {"kind": "random"}
        elif rng.random() < 0.2:
            data["fill"] = {"kind": "value", "value": rng.getrandbits(mbist.PHYS_W)}
        if self.kind == "power_on" and rng.random() < 0.3:
            # Three dead rows are more than the spares can take.
            dead = [{"kind": "dead_row", "r": r} for r in rng.sample(range(self.rows), 3)]
            faults.setdefault(str(rng.choice(self.memories)), []).extend(dead)
        data["faults"] = faults

        steps = self.steps
        if rng.random() < 0.15:
            steps.append({"do": "traffic", "memory": rng.choice(self.memories), "reads_only": True,
                          "count": rng.randint(1, min(32, self.n))})
        if rng.random() < 0.3:
            steps.append({"do": "write", "reg": "IRQ_EN", "value": rng.randint(1, 7)})
        if self.kind == "power_on":
            self.power_on()
        elif self.kind == "meet":
            self.meet(faults)
        if self.kind != "plain":
            runs = rng.randint(0, 1 if self.full else 2)
        elif self.full and rng.random() < 0.8:
            runs = 1
        else:
            runs = rng.randint(1, 3)
        held = False
        for number in range(runs):
            loaded = []
            if not held:
                loaded = self.before_run(faults)
            step, reset, hold = self.run_step(loaded, not held and number < runs - 1)
            if held:
                step.pop("reset", None)
                step.pop("abort", None)
                step["start_at_reset_end"] = True
                reset = None
            steps.append(step)
            held = hold
            if held:
                continue
            if reset:
                steps.append({"do": "wait", "cycles": max(reset["at"], 0) + reset["cycles"] + 8})
            if rng.random() < 0.15:
                steps.append({"do": "write", "reg": "ERR", "value": rng.choice([1, 0xFF00, 0xFFFF])})
            if rng.random() < 0.2:
                steps.append({"do": "read", "reg": rng.choice(IDLE_REGS), "memory": rng.choice(self.memories)})
        if rng.random() < 0.5:
            traffic = self.traffic(rng.choice(self.memories), 0)
            traffic["do"] = "traffic"
            if not self.full and rng.random() < 0.3:
                traffic["addresses"] = "all"
                traffic.pop("count", None)
            steps.append(traffic)
        if rng.random() < 0.2:
            steps.append({"do": "read_results"})
        data["steps"] = steps
        return data


def make_case(seed, build=None, kind=None):
    """Returns the case of a seed, its kind, the reasons for which the model refused drafts and
    whether the last draft was accepted.

    The model refuses a case whose outcome the specification leaves open, such as a read of a
    spare-row word that was never written. Such a draft is drawn again, up to DRAFTS times, and
    the last draft is kept even when refused, so that the case writer reports it."""
    refused = []
    for draft in range(DRAFTS):
        writer = CaseWriter(seed, build, draft, kind)
        data = writer.case()
        try:
            mbist.Case(json.loads(json.dumps(data))).play()
            return data, writer.kind, refused, True
        except mbist.ModelError as error:
            refused.append(str(error))
    return data, writer.kind, refused, False


def write_cases(first, count, folder, build=None, kind=None):
    os.makedirs(folder, exist_ok=True)
    cases = []
    for seed in range(first, first + count):
        data, drawn, refused, accepted = make_case(seed, build, kind)
        with open(os.path.join(folder, data["name"] + ".json"), "w") as handle:
            json.dump(data, handle, indent=1)
            handle.write("\n")
        cases.append((data, drawn, refused, accepted))
    return cases


def main():
    parser = argparse.ArgumentParser(description="GD memory BIST random case writer")
    parser.add_argument("--first", type=int, default=1, help="seed of the first case")
    parser.add_argument("--count", type=int, default=1)
    parser.add_argument("-b", "--build", choices=sorted(mbist.BUILDS), help="one build for every case")
    parser.add_argument("-k", "--kind", choices=list(KINDS), help="one kind for every case")
    parser.add_argument("-o", "--output", required=True)
    args = parser.parse_args()
    cases = write_cases(args.first, args.count, args.output, args.build, args.kind)
    for data, _, refused, _ in cases:
        for reason in refused:
            print(f"{data['name']}: draft refused by the model: {reason}")
    builds = [data["build"] for data, *_ in cases]
    counts = ", ".join(f"{builds.count(build)} {build}" for build in sorted(set(builds)))
    redrawn = sum(1 for *_, refused, _ in cases if refused)
    print(f"{len(cases)} cases, seeds {args.first} to {args.first + args.count - 1}, {counts}, "
          f"{redrawn} drawn again")

    # A refusal rule that takes a whole kind shows here as drafts refused and cases kept refused.
    for kind in KINDS:
        chosen = [case for case in cases if case[1] == kind]
        drafts = sum(len(refused) + accepted for _, _, refused, accepted in chosen)
        refused = sum(len(case[2]) for case in chosen)
        kept = sum(1 for case in chosen if not case[3])
        print(f"{kind}: {len(chosen)} cases, {drafts} drafts drawn, {refused} refused, {kept} kept refused")
    return 0


if __name__ == "__main__":
    sys.exit(main())
