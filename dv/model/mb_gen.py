#!/usr/bin/env python3
import argparse
import json
import os
import shutil
import sys
import time

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

from model import mbist  # noqa: E402


def write_lines(path, lines):
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
        handle.write("\n")


def script_line(cycle, kind, arg, address, a, b):
    return f"{cycle:08x}{kind:02x}{arg:02x}{address:04x}{a:012x}{b:012x}"


def fault_line(memory, fault):
    return (f"{memory:02x}{fault.code():02x}{fault.a:04x}{fault.b:02x}{fault.a2:04x}{fault.b2:02x}"
            f"{fault.p:02x}{fault.v:02x}{0:04x}{fault.t:08x}")


def trace_line(cycle, we, address, data, loose=False):
    return f"{cycle:08x}{int(loose) << 61 | we << 56 | address << 40 | data:016x}"


def run_line(run):
    flags = run.config.flags() | int(run.completed) << 17 | int(run.aborted) << 18 | int(run.passed) << 19
    words = [run.start, run.end, flags, run.config.select, run.raw_end, run.verify_first, run.ops, 0]
    return "".join(f"{word:08x}" for word in words)


def write_case(case, folder):
    block = case.block
    os.makedirs(folder, exist_ok=True)
    faults = [fault_line(k, fault) for k in sorted(case.faults) for fault in case.faults[k]]
    pins = block.pin_lines(case.end)
    traces = [memory.trace for memory in block.memories]

    header = [case.nmem, case.addr_w, len(case.script), len(block.runs), len(faults), len(pins), case.end,
              mbist.DIRECTED_CODES.get(case.data.get("directed"), 0)]
    header += [len(traces[k]) if k < case.nmem else 0 for k in range(mbist.MEM_MAX)]
    write_lines(os.path.join(folder, "case.hex"), [f"{value:08x}" for value in header])
    write_lines(os.path.join(folder, "script.hex"), [script_line(*line) for line in case.script])
    write_lines(os.path.join(folder, "runs.hex"), [run_line(run) for run in block.runs] or ["0" * 64])
    write_lines(os.path.join(folder, "pins.hex"),
                [f"{cycle:08x}{busy << 16 | done << 8 | passed << 4 | irq:08x}"
                 for cycle, busy, done, passed, irq in pins])
    write_lines(os.path.join(folder, "faults.hex"), faults + ["0" * 32])
    for k in range(case.nmem):
        write_lines(os.path.join(folder, f"trace_{k}.hex"),
                    [trace_line(*access) for access in traces[k]] or ["0" * 24])
        write_lines(os.path.join(folder, f"fill_{k}.hex"), [f"{word:010x}" for word in case.fills[k]])
    with open(os.path.join(folder, "info.txt"), "w") as handle:
        handle.write(f"{case.name}\nbuild {case.build}\nseed {case.seed}\n")
        handle.write(f"{case.data.get('description', '')}\n{case.summary()}\n")


def generate(path, parent, build=None):
    name = os.path.splitext(os.path.basename(path))[0]
    try:
        with open(path) as handle:
            data = json.load(handle)
        if build and data.get("build", "reduced") != build:
            return None, ""
        case = mbist.Case(data).play()
        folder = os.path.join(parent, case.name)
        problems = case.verify()
        if problems:
            shutil.rmtree(folder, ignore_errors=True)
            return False, f"{case.name}: FAIL {'; '.join(problems)}"
        write_case(case, folder)
        return True, f"{case.name}: {case.summary()}"
    except (mbist.ModelError, KeyError, ValueError, TypeError) as error:
        shutil.rmtree(os.path.join(parent, name), ignore_errors=True)
        return False, f"{name}: FAIL {error}"


def main():
    parser = argparse.ArgumentParser(description="GD memory BIST case writer")
    parser.add_argument("cases", nargs="+")
    parser.add_argument("-o", "--output", required=True)
    parser.add_argument("-b", "--build", choices=sorted(mbist.BUILDS))
    parser.add_argument("-q", "--quiet", action="store_true", help="no timing on each line")
    args = parser.parse_args()

    failures = 0
    for path in args.cases:
        started = time.time()
        ok, line = generate(path, args.output, args.build)
        if ok is None:
            continue
        failures += not ok
        if ok and not args.quiet:
            line += f" ({time.time() - started:.1f} s)"
        print(line, flush=True)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
