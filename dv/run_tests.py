#!/usr/bin/env python3
import argparse
import concurrent.futures
import fnmatch
import glob
import hashlib
import json
import os
import re
import shutil
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
BUILD = os.path.join(ROOT, "build", "tb")
TESTS = os.path.join(ROOT, "build", "tests")
BUILDS = (9, 4)
COVERAGE = os.path.join(ROOT, "build", "cov")
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user"]
RECORD = os.path.join(COVERAGE, "run.json")
LARGE_SOURCE = 2 << 20  # bytes of generated C++

DIRECTED = (
    "registers",
    "interrupt",
    "log_pop",
    "two_chains",
    "codec_reset",
    "apb_reset",
    "capture_abort_lat0",
    "capture_abort_lat1",
    "capture_abort_lat20",
    "capture_reset_lat0",
    "capture_reset_lat1",
    "capture_reset_lat20",
    "dict_write_reset",
    "overflow_apb_reset",
    "resume_pops",
    "handshake_reset",
    "log_arm_reset",
    "mode_apb_reset",
    "capture_edge_lat0",
    "capture_edge_lat1",
    "capture_edge_lat20",
    "dict_write_reset_sweep",
    "capture_edge_sweep",
    "mode_apb_reset_sweep",
    "handshake_reset_sweep",
    "overflow_apb_reset_sweep",
    "pattern_clear_reset_sweep",
    "overflow_codec_reset_sweep",
)

# The scripts of the controller, the memory BIST and the clock controller build
# two testbenches each and run every case in one step, so they get a multiple of
# the step time. So does the analyzer's unit script, which runs its random
# streams at both sizes. The diagnosis decoder's script builds both sizes and
# runs every single and double failure at N = 511 in one step, which takes close
# to the step time on a quiet host. Each system test also builds the codec.
UNIT_TIMEOUT_SCALE = {"lbist": 6, "lbist_system": 4, "diag_decoder": 3, "mbist": 4, "mb_bira": 2,
                      "occ": 3, "occ_system": 4}

# These pick their reset point from the seed, so they run on four seeds from --seed.
SEEDED = ("codec_reset", "apb_reset", "handshake_reset", "mode_apb_reset")
SEED_COUNT = 4


class Result:
    def __init__(self, name, passed, detail, seconds=0.0, coverage=False):
        self.name = name
        self.passed = passed
        self.detail = detail
        self.seconds = seconds
        self.coverage = coverage


def run(command, log_path, timeout, env=None, mode="w"):
    start = time.time()
    with open(log_path, mode) as log:
        try:
            completed = subprocess.run(
                command, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT, timeout=timeout, env=env
            )
            code = completed.returncode
        except subprocess.TimeoutExpired:
            code = None
        except OSError as error:
            log.write("cannot run %s: %s\n" % (command[0], error))
            code = -1
    return code, time.time() - start


def read_lines(path):
    try:
        with open(path, errors="replace") as handle:
            return handle.read().splitlines()
    except OSError:
        return []


# BUILDS
def cores():
    try:
        return len(os.sched_getaffinity(0))
    except AttributeError:
        return os.cpu_count() or 1


def fingerprints(folder):
    prints = {}
    if os.path.isdir(folder):
        for name in os.listdir(folder):
            if name.endswith((".cpp", ".h", ".mk")):
                path = os.path.join(folder, name)
                with open(path, "rb") as handle:
                    prints[name] = (hashlib.sha1(handle.read()).hexdigest(),
                                    os.stat(path).st_mtime_ns)
    return prints


# Verilator rewrites every output file. A file whose text did not change gets
# its old time back, so make recompiles only what a source edit reached.
def restore_times(folder, prints):
    for name, (digest, mtime) in prints.items():
        path = os.path.join(folder, name)
        if os.path.exists(path):
            with open(path, "rb") as handle:
                if hashlib.sha1(handle.read()).hexdigest() == digest:
                    os.utime(path, ns=(mtime, mtime))


# A folder built with other options is cleared first. A build of the same
# command in another tree, such as the unmutated copy of a mutant run, seeds an
# empty folder with its objects.
def seed_folder(folder, command):
    if os.path.exists(os.path.join(folder, "command.txt")):
        if read_lines(os.path.join(folder, "command.txt")) == [command]:
            return
        shutil.rmtree(folder)
    reuse = os.environ.get("GD_REUSE_ROOT")
    if not reuse:
        return
    source = os.path.join(reuse, os.path.relpath(folder, ROOT))
    if read_lines(os.path.join(source, "command.txt")) != [command]:
        return
    shutil.rmtree(folder, ignore_errors=True)
    shutil.copytree(source, folder, symlinks=True)


# The testbench initial block becomes one C++ function of some 90,000 lines.
# Files that large are compiled without optimization, because -Os spends
# minutes on them and they are not where the simulation spends its time.
def large_file_rules(folder):
    rules = []
    for name in sorted(os.listdir(folder)):
        path = os.path.join(folder, name)
        if name.endswith(".cpp") and not name.endswith("__Slow.cpp") and \
                os.path.getsize(path) > LARGE_SOURCE:
            target = name[:-4] + ".o"
            rules.append("%s: OPT_FAST = -O0\n" % target)
            rules.append("%s: VK_PCH_I_FAST = -include Vtb_top__pch.h\n" % target)
    path = os.path.join(folder, "large_files.mk")
    with open(path, "w") as handle:
        handle.writelines(rules)
    return path


def build(m, jobs, coverage):
    folder = os.path.join(BUILD, "m%d" % m)
    log = os.path.join(folder, "build.log")
    command = [
        "verilator",
        "--cc",
        "--exe",
        "--main",
        "--timing",
        "--assert",
        "-Wno-fatal",
        "--timescale",
        "1ns/1ps",
        "-GM=%d" % m,
    ] + (COVERAGE_FLAGS if coverage else []) + [
        "--top-module",
        "tb_top",
        "-o",
        "tb",
        "-f",
        "rtl/gd_codec.f",
        "dv/models/fakeram7_256x256.v",
        "-f",
        "dv/sva/gd_sva.f",
        "-f",
        "dv/tb/tb.f",
    ]
    missing = [path for path in file_list_entries() if not os.path.exists(os.path.join(ROOT, path))]
    if missing:
        os.makedirs(folder, exist_ok=True)
        with open(log, "w") as handle:
            handle.write("missing sources: %s\n" % " ".join(missing))
        return None, "missing " + ", ".join(missing)
    signature = " ".join(command) + " MAKEFLAGS=" + os.environ.get("MAKEFLAGS", "")
    seed_folder(folder, signature)
    os.makedirs(folder, exist_ok=True)
    prints = fingerprints(folder)
    code, _ = run(command + ["-Mdir", folder], log, 3600)
    binary = os.path.join(folder, "tb")
    if code == 0:
        restore_times(folder, prints)
        with open(os.path.join(folder, "command.txt"), "w") as handle:
            handle.write(signature + "\n")
        env = dict(os.environ, MAKEFILES=large_file_rules(folder))
        code, _ = run(["make", "-C", folder, "-f", "Vtb_top.mk", "-j", str(jobs)], log, 3600, env,
                      "a")
    if code != 0 or not os.path.exists(binary):
        errors = [line for line in read_lines(log) if line.startswith("%Error")]
        return None, errors[0] if errors else "build failed, see %s" % log
    return binary, ""


def file_list_entries():
    entries = ["dv/models/fakeram7_256x256.v"]
    for listing in ("rtl/gd_codec.f", "dv/sva/gd_sva.f", "dv/tb/tb.f"):
        entries.append(listing)
        for line in read_lines(os.path.join(ROOT, listing)):
            line = line.strip()
            if line and not line.startswith(("+", "-", "//", "#")):
                entries.append(line)
    return entries


# SIMULATION
def judge(name, code, seconds, log, timeout):
    lines = read_lines(log)
    fails = [line for line in lines if line.startswith("FAIL")]
    errors = [line for line in lines if line.startswith(("%Error", "ERROR"))]
    passed_line = any(line.strip() == "PASS %s" % name for line in lines)
    if code is None:
        return Result(name, False, "time-out after %d s" % timeout, seconds)
    if fails or errors:
        first = (fails + errors)[0]
        return Result(name, False, first[:160], seconds)
    if code != 0:
        return Result(name, False, "exit code %d, see %s" % (code, log), seconds)
    if not passed_line:
        return Result(name, False, "no PASS line, see %s" % log, seconds)
    return Result(name, True, "", seconds)


def simulate(binary, name, arguments, log, args, seed=None):
    command = [binary] + arguments + [
        "+verilator+rand+reset+2",
        "+verilator+seed+%d" % (args.seed if seed is None else seed),
    ]
    if args.coverage:
        command.append("+verilator+coverage+file+%s" % coverage_file(name))
    code, seconds = run(command, log, args.timeout)
    result = judge(name, code, seconds, log, args.timeout)
    result.coverage = args.coverage
    return result


def case_name(case):
    return os.path.splitext(os.path.basename(case))[0]


def vector_test(case, binaries, vectors, args):
    name = case_name(case)
    folder = os.path.join(TESTS, name)
    m = case_build(case)
    if m is None:
        return Result(name, False, "unreadable case file %s" % case)
    if m not in binaries:
        return Result(name, False, "no build for m = %d" % m)
    binary, why = binaries[m]
    if not vectors.get(name):
        return Result(name, False, "vector generation failed, see %s/gen.log" % folder)
    if binary is None:
        return Result(name, False, "m%d build failed: %s" % (m, why))
    return simulate(binary, name, ["+vectors=%s" % folder, "+name=%s" % name],
                    os.path.join(folder, "sim.log"), args)


def directed_name(test, m, seed):
    return "%s_m%d" % (test, m) + ("" if seed is None else "_s%d" % seed)


def directed_seeds(test, args):
    return range(args.seed, args.seed + SEED_COUNT) if test in SEEDED else (None,)


def directed_test(test, m, seed, binaries, args):
    name = directed_name(test, m, seed)
    binary, why = binaries[m]
    if binary is None:
        return Result(name, False, "m%d build failed: %s" % (m, why))
    folder = os.path.join(BUILD, "directed")
    os.makedirs(folder, exist_ok=True)
    return simulate(binary, name, ["+test=%s" % test, "+name=%s" % name],
                    os.path.join(folder, name + ".log"), args, seed)


# VECTORS
# galois compiles its decoder once per process, which takes most of the time
# of a case, so each generator process is given a batch of cases.
def model_stamp(case):
    digest = hashlib.sha1()
    for path in [case] + sorted(glob.glob(os.path.join(ROOT, "dv", "model", "*.py"))):
        with open(path, "rb") as handle:
            digest.update(os.path.basename(path).encode() + b"\0" + handle.read())
    return digest.hexdigest()


def vectors_ready(folder, stamp):
    return read_lines(os.path.join(folder, "stamp.txt")) == [stamp] and \
        os.path.exists(os.path.join(folder, "summary.hex"))


# Vectors of an unchanged case and model are taken from the folder of an
# earlier run, or from the same folder of the reuse tree.
def reuse_vectors(case):
    folder = os.path.join(TESTS, case_name(case))
    stamp = model_stamp(case)
    if vectors_ready(folder, stamp):
        return True
    reuse = os.environ.get("GD_REUSE_ROOT")
    if reuse:
        source = os.path.join(reuse, os.path.relpath(folder, ROOT))
        if vectors_ready(source, stamp):
            shutil.rmtree(folder, ignore_errors=True)
            shutil.copytree(source, folder)
            return True
    return False


def generate(batch, number, timeout):
    for case in batch:
        folder = os.path.join(TESTS, case_name(case))
        os.makedirs(folder, exist_ok=True)
        if os.path.exists(os.path.join(folder, "stamp.txt")):
            os.remove(os.path.join(folder, "stamp.txt"))
    log = os.path.join(TESTS, "gen_%d.log" % number)
    generator = os.path.join(ROOT, "dv", "model", "gd_gen.py")
    if not os.path.exists(generator):
        lines = ["dv/model/gd_gen.py missing"]
    else:
        output = TESTS if len(batch) > 1 else os.path.join(TESTS, case_name(batch[0]))
        run([sys.executable, generator] + batch + ["-o", output], log, timeout * len(batch))
        lines = read_lines(log)
    done = {}
    for case in batch:
        name = case_name(case)
        own = [line for line in lines if line.startswith(name + ": ")]
        passed = any(re.match(r"^%s: \d+ cycles, " % re.escape(name), line) for line in own) \
            and not any(line.startswith(name + ": FAIL") for line in own)
        folder = os.path.join(TESTS, name)
        with open(os.path.join(folder, "gen.log"), "w") as handle:
            handle.write("\n".join(own or ["no result line, see %s" % log]) + "\n")
        if passed:
            with open(os.path.join(folder, "stamp.txt"), "w") as handle:
                handle.write(model_stamp(case) + "\n")
        done[name] = bool(passed)
    return done


def batches(cases, jobs):
    groups = {}
    for case in cases:
        groups.setdefault(case_build(case), []).append(case)
    out = []
    for m in sorted(groups, key=str):
        members = groups[m]
        count = max(1, min(jobs, (len(members) + 7) // 8))
        out += [members[index::count] for index in range(count)]
    return out


# COVERAGE
def coverage_file(name):
    return os.path.join(COVERAGE, "data", name + ".dat")


def coverage_report(results, args):
    data = [coverage_file(result.name) for result in results if result.coverage]
    missing = [path for path in data if not os.path.exists(path)]
    data += glob.glob(os.path.join(COVERAGE, "data", "unit_*.dat"))
    if missing:
        print("coverage: no data from %s" % ", ".join(
            os.path.basename(path) for path in missing[:4]))
        return 1
    if not data:
        print("coverage: no simulation ran")
        return 1
    merged = os.path.join(COVERAGE, "coverage.dat")
    log = os.path.join(COVERAGE, "merge.log")
    if os.path.exists(merged):
        os.remove(merged)
    code, _ = run(["verilator_coverage", "-write", merged] + data, log, args.timeout)
    if code != 0 or not os.path.exists(merged):
        print("coverage: verilator_coverage failed, see %s" % log)
        return 1
    command = [sys.executable, os.path.join(ROOT, "dv", "coverage_report.py"), merged]
    if args.details:
        command.append("--details")
    sys.stdout.flush()
    return subprocess.run(command, cwd=ROOT).returncode


# RECORDED RUN
# make test runs the suite on the coverage builds and records it, so that make
# coverage reports on that run as long as no source has changed since.
def run_stamp(args):
    digest = hashlib.sha1()
    for top in ("rtl", "dv"):
        for folder, folders, files in os.walk(os.path.join(ROOT, top)):
            folders[:] = sorted(name for name in folders if name != "__pycache__")
            for name in sorted(files):
                if not name.endswith(".pyc"):
                    path = os.path.join(folder, name)
                    with open(path, "rb") as handle:
                        digest.update(os.path.relpath(path, ROOT).encode() + b"\0" +
                                      handle.read())
    try:
        version = subprocess.run(["verilator", "--version"], capture_output=True,
                                 text=True).stdout
    except OSError:
        version = "no verilator"
    digest.update(json.dumps([version, sys.version, args.filter, args.m, args.seed,
                              args.timeout]).encode())
    return digest.hexdigest()


def save_record(stamp, results):
    with open(RECORD, "w") as handle:
        json.dump({"stamp": stamp, "results": [vars(result) for result in results]}, handle,
                  indent=1)


def load_record(stamp):
    try:
        with open(RECORD) as handle:
            record = json.load(handle)
        results = [Result(**fields) for fields in record["results"]]
    except (OSError, ValueError, KeyError, TypeError):
        return None
    if record.get("stamp") != stamp or not results:
        return None
    if any(result.coverage and not os.path.exists(coverage_file(result.name))
           for result in results):
        return None
    return results


# UNIT TESTBENCHES AND MODEL
def unit_name(script):
    folder = os.path.relpath(os.path.dirname(script), os.path.join(ROOT, "dv"))
    return folder[len("unit/"):] if folder.startswith("unit/") else folder.replace("/", "_")


# The testbenches of the logic BIST controller, the memory BIST and the clock
# controller follow the unit protocol.
def unit_scripts():
    scripts = sorted(glob.glob(os.path.join(ROOT, "dv", "unit", "*", "run.sh")))
    for folder in ("lbist", "lbist/system", "mbist", "occ", "occ/system"):
        scripts.append(os.path.join(ROOT, "dv", folder, "run.sh"))
    return scripts


def unit_tests(script, args):
    unit = unit_name(script)
    log = os.path.join(BUILD, "unit_%s.log" % unit)
    env = None
    if args.coverage:
        env = dict(os.environ, BUILD=os.path.join(COVERAGE, "unit_" + unit),
                   COVERAGE_DATA=os.path.join(COVERAGE, "data"))
    # The memory BIST's suite ends last, so it takes half the jobs for its
    # simulations, and every job once the rest of the run has ended.
    if unit == "mbist" and "MBIST_JOBS" not in os.environ:
        env = dict(env or os.environ, MBIST_JOBS=str(max(2, args.jobs // 2)),
                   MBIST_JOBS_FILE=mbist_jobs_file())
    timeout = args.timeout * UNIT_TIMEOUT_SCALE.get(unit, 1)
    code, seconds = run(["bash", script], log, timeout, env)
    results = []
    for line in read_lines(log):
        match = re.match(r"^(PASS|FAIL) ([^\s:]+):?(.*)$", line)
        if match:
            results.append(Result(match.group(2), match.group(1) == "PASS", match.group(3).strip(),
                                  seconds))
    if code is None:
        results.append(Result("unit_" + unit, False, "time-out after %d s" % timeout, seconds))
    elif not results:
        results.append(Result("unit_" + unit, False, "no PASS or FAIL line, see %s" % log, seconds))
    elif code != 0 and all(result.passed for result in results):
        results.append(Result("unit_" + unit, False, "exit code %d, see %s" % (code, log), seconds))
    if args.coverage and not own_coverage(unit):
        results.append(Result("unit_" + unit, False, "no coverage data, see %s" % log, seconds))
    return results


# The data of lbist_system also matches unit_lbist_*, so a file belongs to the
# script with the longest name that prefixes it.
def own_coverage(unit):
    names = [unit_name(script) for script in unit_scripts()] + [unit]
    owned = []
    for path in glob.glob(os.path.join(COVERAGE, "data", "unit_%s_*.dat" % unit)):
        stem = os.path.basename(path)[len("unit_"):]
        if max((name for name in names if stem.startswith(name + "_")), key=len) == unit:
            owned.append(path)
    return owned


# dv/mbist/run.sh reads its job limit from this file before each simulation.
def mbist_jobs_file():
    return os.path.join(BUILD, "mbist_jobs.txt")


def set_mbist_jobs(count):
    with open(mbist_jobs_file(), "w") as handle:
        handle.write("%d\n" % count)


def model_tests(args):
    log = os.path.join(BUILD, "model_pytest.log")
    code, seconds = run([sys.executable, "-m", "pytest", "-q", "dv/model"], log, args.timeout)
    if code is None:
        return Result("model_pytest", False, "time-out after %d s" % args.timeout, seconds)
    if code != 0:
        tail = [line for line in read_lines(log) if line.strip()][-1:]
        return Result("model_pytest", False, (tail[0] if tail else "pytest failed")[:160], seconds)
    return Result("model_pytest", True, "", seconds)


def case_build(case):
    try:
        with open(case) as handle:
            return int(json.load(handle).get("m", 9))
    except (OSError, ValueError, TypeError):
        return None


def known_failures():
    known = {}
    for line in read_lines(os.path.join(ROOT, "dv", "tests", "known_failures.txt")):
        line = line.strip()
        if line and not line.startswith("#"):
            parts = line.split(None, 1)
            known[parts[0]] = parts[1] if len(parts) > 1 else ""
    return known


def selected(name, patterns):
    if not patterns:
        return True
    for pattern in patterns:
        if any(char in pattern for char in "*?["):
            if fnmatch.fnmatch(name, pattern):
                return True
        elif pattern in name:
            return True
    return False


def result_table(results, skipped):
    known = known_failures()
    width = max([len(result.name) for result in results] + [len(name) for name in skipped] + [4])
    passed = failed = 0
    print("%-*s  %-13s  %7s  %s" % (width, "test", "result", "seconds", "detail"))
    for result in results:
        if result.passed:
            status = "pass"
            passed += 1
        elif result.name in known:
            status = "known failure"
            result.detail = known[result.name] + (" (" + result.detail + ")" if result.detail else "")
        else:
            status = "FAIL"
            failed += 1
        detail = result.detail if len(result.detail) <= 120 else result.detail[:117] + "..."
        print("%-*s  %-13s  %7.1f  %s" % (width, result.name, status, result.seconds, detail))
    for name in skipped:
        print("%-*s  %-13s  %7s  %s" % (width, name, "not run", "-", "stopped at the first failure"))
    if not results:
        failed += 1
        print("no test selected")
    print("%d passed, %d failed" % (passed, failed))
    return failed


def main():
    parser = argparse.ArgumentParser(description="Build the testbench and run the test suite.")
    parser.add_argument("filter", nargs="*", help="test name substrings or glob patterns")
    parser.add_argument("-j", "--jobs", type=int, default=cores())
    parser.add_argument("--timeout", type=int, default=600, help="seconds per step")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--m", type=int, choices=BUILDS, action="append",
                        help="run only the tests of this build (repeatable)")
    parser.add_argument("--coverage", action="store_true",
                        help="report coverage of the recorded run of the same sources, or run "
                        "the suite with coverage into build/cov and report it")
    parser.add_argument("--keep-coverage", action="store_true",
                        help="run the suite with coverage into build/cov and record it for a "
                        "later --coverage, without the report")
    parser.add_argument("--fail-fast", action="store_true",
                        default=os.environ.get("GD_FAIL_FAST") == "1",
                        help="start no test after the first failure (also GD_FAIL_FAST=1)")
    parser.add_argument("--details", action="store_true",
                        help="with --coverage, list every line and arm not covered")
    args = parser.parse_args()
    report = args.coverage
    args.coverage = args.coverage or args.keep_coverage
    global BUILD, TESTS
    stamp = None
    if args.coverage:
        BUILD = os.path.join(COVERAGE, "tb")
        TESTS = os.path.join(COVERAGE, "tests")
        stamp = run_stamp(args)
        recorded = load_record(stamp) if report else None
        if recorded is not None:
            print("reusing the run recorded in %s" % os.path.relpath(RECORD, ROOT))
            failed = result_table(recorded, [])
            print()
            return 1 if coverage_report(recorded, args) != 0 or failed else 0
        if os.path.exists(RECORD):
            os.remove(RECORD)
        shutil.rmtree(os.path.join(COVERAGE, "data"), ignore_errors=True)
        os.makedirs(os.path.join(COVERAGE, "data"))
    builds = tuple(args.m) if args.m else BUILDS
    os.makedirs(BUILD, exist_ok=True)
    os.makedirs(TESTS, exist_ok=True)

    # SELECTION
    cases = sorted(glob.glob(os.path.join(ROOT, "dv", "tests", "cases", "*.json")))
    cases = [case for case in cases if selected(case_name(case), args.filter)
             and (not args.m or case_build(case) in builds)]
    directed = [(test, m, seed) for test in DIRECTED for m in builds
                for seed in directed_seeds(test, args)
                if selected(directed_name(test, m, seed), args.filter)]
    units = [script for script in unit_scripts() if selected(unit_name(script), args.filter)]
    model_files = glob.glob(os.path.join(ROOT, "dv", "model", "test_*.py")) + glob.glob(
        os.path.join(ROOT, "dv", "model", "*_test.py"))
    run_model = bool(model_files) and selected("model_pytest", args.filter)
    needed = set(m for _, m, _ in directed) | set(case_build(case) for case in cases)
    needed &= set(builds)

    # ORDER
    # A test named whole on the command line is the one most likely to fail, so
    # it starts first. The long unit runs start early to keep every core busy.
    tests = [("case", case_name(case), case) for case in cases]
    tests += [("directed", directed_name(test, m, seed), (test, m, seed))
              for test, m, seed in directed]
    order = sorted(range(len(tests)), key=lambda index: tests[index][1] not in args.filter)

    # RUN
    vectors = {}
    pending = []
    for case in cases:
        if case_build(case) is None:
            vectors[case_name(case)] = False
        elif reuse_vectors(case):
            vectors[case_name(case)] = True
        else:
            pending.append(case)
    binaries = {}
    results = {}
    stopped = False
    mbist = [script for script in units if unit_name(script) == "mbist"]
    widen_mbist = bool(mbist) and "MBIST_JOBS" not in os.environ
    if widen_mbist:
        set_mbist_jobs(max(2, args.jobs // 2))
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        jobs = {}
        for m in needed:
            jobs[pool.submit(build, m, max(1, args.jobs // len(needed)), args.coverage)] = ("build", m)
        # The memory BIST's suite ends last, so it starts with the builds,
        # unless the run stops at its first failure.
        first = [] if args.fail_fast else mbist
        for script in first:
            jobs[pool.submit(unit_tests, script, args)] = ("unit", script)
        for number, batch in enumerate(batches(pending, args.jobs)):
            jobs[pool.submit(generate, batch, number, args.timeout)] = ("vectors", number)
        for script in units:
            if script not in first:
                jobs[pool.submit(unit_tests, script, args)] = ("unit", script)
        if run_model:
            jobs[pool.submit(model_tests, args)] = ("model", None)
        waiting = [tests[index] for index in order]
        while jobs:
            if widen_mbist and not waiting and all(
                    jobs[future] == ("unit", mbist[0]) for future in jobs):
                set_mbist_jobs(max(2, args.jobs))
                widen_mbist = False
            done, _ = concurrent.futures.wait(jobs, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                kind, key = jobs.pop(future)
                if future.cancelled():
                    continue
                value = future.result()
                if kind == "build":
                    binaries[key] = value
                    if value[0] is None:
                        print("build m%d failed: %s" % (key, value[1]), flush=True)
                elif kind == "vectors":
                    vectors.update(value)
                elif kind == "model":
                    results[(kind, key)] = [value]
                else:
                    results[(kind, key)] = value
            if args.fail_fast and not stopped and any(
                    not result.passed for value in results.values()
                    for result in (value if isinstance(value, list) else [value])):
                stopped = True
                for future in list(jobs):
                    if jobs[future][0] != "build" and future.cancel():
                        del jobs[future]
            if stopped:
                continue
            for test in list(waiting):
                kind, name, item = test
                m = case_build(item) if kind == "case" else item[1]
                if m in needed and m not in binaries:
                    continue
                if kind == "case" and name not in vectors:
                    continue
                waiting.remove(test)
                if kind == "case":
                    future = pool.submit(vector_test, item, binaries, vectors, args)
                else:
                    future = pool.submit(directed_test, item[0], item[1], item[2], binaries, args)
                jobs[future] = (kind, name)

    # RESULT TABLE
    ordered = [results[(kind, name)] for kind, name, _ in tests if (kind, name) in results]
    for key in [("unit", script) for script in units] + [("model", None)]:
        ordered += results.get(key, [])
    skipped = [name for kind, name, _ in tests if (kind, name) not in results]
    if not stopped and skipped:
        ordered += [Result(name, False, "did not run") for name in skipped]
        skipped = []
    if args.coverage and not stopped and stamp == run_stamp(args):
        save_record(stamp, ordered)
    failed = result_table(ordered, skipped)
    if report:
        print()
        if coverage_report(ordered, args) != 0:
            return 1
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
