#!/usr/bin/env python3
import argparse
import copy
import os
import sys
import time

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

from model import lbist  # noqa: E402

WATCHDOG_MARGIN = 2000

# The status walk also runs its case without the abort and with the acknowledge stuck high, each
# written as a case of its own in a subfolder. A case may name more variants under "variants".
STATUS_VARIANTS = {
    "full": {"abort_cycle": 0},
    "stuck": {"abort_cycle": 0, "occ_mode": lbist.OCC_STUCK_HIGH},
}
VARIANT_FIELDS = ("abort_cycle", "occ_mode", "latency")

# Directed tests that read STATUS and PATTERN on every clock, and how many clocks they read after
# the end. The register reset walk reads on past a reset that ends the run at once.
TRACED = {"status_walk": 4, "status_preset": 16}


def setup_values(case, result):
    config = case.config
    watchdog = case.watchdog if case.watchdog is not None else result.end + WATCHDOG_MARGIN
    return [
        config.n,
        config.length,
        config.cadence,
        config.window,
        config.start_address,
        int(config.stop_on_fail),
        config.occ_mode,
        config.latency,
        watchdog,
        0 if case.expect == "exact" else 1,
        config.abort_cycle,
        case.seed & 0xFFFFFFFF,
        case.load_count,
        case.ctrl,
    ]


def fault_lines(case):
    lines = []
    for item in case.fault_items:
        value = lbist.FAULT_CODES[item["kind"]] << 60 | item["chain"]
        if item["kind"] in lbist.CELL_FAULTS:
            value |= item["cycle"] << 9
        lines.append(f"{value:016x}")
    lines.append(f"{0:016x}")
    return lines


def write_lines(path, lines):
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
        handle.write("\n")


def write_case(case, result, folder, after=0):
    os.makedirs(folder, exist_ok=True)
    registers = result.registers()

    write_lines(os.path.join(folder, "setup.hex"), [f"{value:08x}" for value in setup_values(case, result)])
    write_lines(os.path.join(folder, "program.hex"), [f"{word:064x}" for word in case.memory])
    write_lines(os.path.join(folder, "faults.hex"), fault_lines(case))
    write_lines(os.path.join(folder, "shifts.hex"), [f"{cycle:08x}{row:0128x}" for cycle, row in result.shifts])
    write_lines(os.path.join(folder, "requests.hex"), [f"{cycle:08x}" for cycle in result.requests])

    values = [result.end] + [registers[name] for name in
                             ("RESULT", "FAILS", "FIRST_SIG0", "FIRST_SIG1", "LAST_SIG0", "LAST_SIG1", "ERR")]
    values += [len(result.shifts), len(result.requests)]
    write_lines(os.path.join(folder, "result.hex"), [f"{value:08x}" for value in values])
    if case.capture is not None:
        case.capture.write_files(folder, result.capture_pulses, [begin for begin, _ in result.captures])

    # Registers written by the run's compares and first timeout, for runs cut by a controller reset
    names = ("RESULT", "FAILS", "FIRST_SIG0", "FIRST_SIG1", "LAST_SIG0", "LAST_SIG1", "ERR")
    write_lines(os.path.join(folder, "cuts.hex"),
                [f"{cycle:08x}" + "".join(f"{snapshot[name]:08x}" for name in names)
                 for cycle, snapshot in result.events])

    # STATUS[15:0] and PATTERN read in every cycle from t0 + 1 to a few cycles after the end
    if after:
        write_lines(os.path.join(folder, "status.hex"),
                    [f"{cycle:08x}{status:08x}{pattern:08x}"
                     for cycle, (status, pattern) in enumerate(lbist.status_trace(result, case.config, after), 1)])

    # PATTERN reads of a long run, cycle and value
    if case.description.get("long"):
        first, last = result.first_capture, result.first_capture + (result.patterns - 1) * result.period
        middle = result.first_capture + (result.patterns // 2) * result.period
        cycles = [first - 1, first + 2, middle + 1, last - 1, last + 2, result.end + 6]
        write_lines(os.path.join(folder, "probes.hex"),
                    [f"{cycle:08x}{lbist.pattern_at(result, cycle):08x}" for cycle in cycles])


def summary(case, result):
    registers = result.registers()
    errors = ",".join(lbist.ERR_NAMES[e] for e in sorted(result.errors)) or "none"
    verdict = "pass" if result.passed else f"fail in {result.failing} (first {result.first_fail})"
    return (f"{case.name}: {result.end} cycles, {len(result.shifts)} shifts, {len(result.requests)} captures, "
            f"{result.phases_run} phases, {verdict}, errors {errors}, ends in {result.end_state}, "
            f"RESULT {registers['RESULT']:08x}")


def generate(path, parent):
    name = os.path.splitext(os.path.basename(path))[0]
    try:
        case = lbist.load_case(path)
        result = case.run()
        problems = case.verify(result)
        if problems:
            return False, f"{case.name or name}: FAIL {'; '.join(problems)}"
        folder = os.path.join(parent, case.name)
        directed = case.description.get("directed")
        after = TRACED.get(directed, 0)
        write_case(case, result, folder, after)
        variants = dict(STATUS_VARIANTS) if directed == "status_walk" else {}
        variants.update(case.description.get("variants", {}))
        for variant, changes in variants.items():
            other = copy.copy(case)
            other.config = copy.copy(case.config)
            for key, value in changes.items():
                if key not in VARIANT_FIELDS:
                    raise lbist.ModelError(f"variant {variant}: {key} cannot be changed")
                setattr(other.config, key, value)
            other.config.check()
            write_case(other, other.run(), os.path.join(folder, variant), after)
        return True, summary(case, result)
    except (lbist.ModelError, KeyError, ValueError, TypeError) as error:
        return False, f"{name}: FAIL {error}"


def main():
    parser = argparse.ArgumentParser(description="GD logic BIST case writer")
    parser.add_argument("cases", nargs="+")
    parser.add_argument("-o", "--output", required=True)
    parser.add_argument("-q", "--quiet", action="store_true", help="no timing on each line")
    args = parser.parse_args()

    failures = 0
    for path in args.cases:
        started = time.time()
        ok, line = generate(path, args.output)
        failures += not ok
        if ok and not args.quiet:
            line += f" ({time.time() - started:.1f} s)"
        print(line, flush=True)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
