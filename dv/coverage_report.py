#!/usr/bin/env python3
import argparse
import os
import re
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
POINT = re.compile(r"^C '(.*)' (\d+)$")
EXCLUSION = re.compile(r"^(\S+)\s+(all|\d+(?:-\d+)?|/(?:[^/\\]|\\.)+/)\s+(\S.*)$")
MIN_REASON_WORDS = 3


class CoverageError(Exception):
    pass


# INPUTS
def rtl_files(listing):
    path = os.path.join(ROOT, listing)
    if not os.path.exists(path):
        raise CoverageError("file list %s missing" % listing)
    files = []
    with open(path) as handle:
        for line in handle:
            line = line.strip()
            if line and not line.startswith(("+", "-", "//", "#")):
                if not os.path.exists(os.path.join(ROOT, line)):
                    raise CoverageError("%s lists %s, which is missing" % (listing, line))
                files.append(line)
    if not files:
        raise CoverageError("%s lists no file" % listing)
    return files


def read_points(path):
    if not os.path.exists(path):
        raise CoverageError("coverage data %s missing" % path)
    points = []
    with open(path, errors="replace") as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if not line or line.startswith("#"):
                continue
            match = POINT.match(line)
            if not match:
                raise CoverageError("%s:%d: cannot parse %r" % (path, number, line[:80]))
            fields = {}
            for item in match.group(1).split("\x01"):
                if not item:
                    continue
                if "\x02" not in item:
                    raise CoverageError("%s:%d: cannot parse field %r" % (path, number, item))
                key, value = item.split("\x02", 1)
                fields[key] = value
            if not all(key in fields for key in ("f", "l", "t", "o")):
                raise CoverageError("%s:%d: point without file, line, type or comment" %
                                    (path, number))
            fields["count"] = int(match.group(2))
            points.append(fields)
    if not points:
        raise CoverageError("coverage data %s holds no point" % path)
    return points


def span(text, default):
    lines = set()
    for part in (text or default).split(","):
        if "-" in part:
            first, last = part.split("-", 1)
            lines.update(range(int(first), int(last) + 1))
        elif part:
            lines.add(int(part))
    return lines


def read_exclusions(path, files):
    exclusions = []
    if not os.path.exists(path):
        raise CoverageError("exclusion file %s missing" % path)
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            match = EXCLUSION.match(line)
            if not match:
                raise CoverageError("%s:%d: expected file, line or /pattern/, reason" %
                                    (path, number))
            name, selector, reason = match.groups()
            if len(reason.split()) < MIN_REASON_WORDS:
                raise CoverageError("%s:%d: the reason is missing or too short" % (path, number))
            if name not in files:
                raise CoverageError("%s:%d: %s is not an RTL file" % (path, number, name))
            with open(os.path.join(ROOT, name), errors="replace") as source:
                text = source.read().splitlines()
            if selector == "all":
                lines = set(range(1, len(text) + 1))
            elif selector.startswith("/"):
                pattern = re.compile(selector[1:-1])
                lines = set(index + 1 for index, source_line in enumerate(text)
                            if pattern.search(source_line))
            else:
                lines = span(selector, "")
            if not lines or max(lines) > len(text):
                raise CoverageError("%s:%d: %s selects no line of %s" %
                                    (path, number, selector, name))
            exclusions.append({"where": "%s:%d" % (path, number), "file": name, "lines": lines,
                               "whole": selector == "all", "reason": reason, "used": 0})
    return exclusions


# A file with neither a process nor a conditional operator, such as the top
# level, has nothing for the simulator to count.
def has_logic(name):
    with open(os.path.join(ROOT, name), errors="replace") as handle:
        text = re.sub(r"//.*", "", handle.read())
    return re.search(r"\balways\b|\?", text) is not None


# MEASURES
# Instances and builds are merged, so a line or arm counts as covered when
# any instance of its module reached it in either build.
def measure(points, files, exclusions):
    line_counts = {name: {} for name in files}
    arms = {name: {} for name in files}
    for point in points:
        name = point["f"]
        if name not in line_counts:
            continue
        kind, comment, count = point["t"], point["o"], point["count"]
        if kind == "line":
            for line in span(point.get("S"), point["l"]):
                key = (line, point["l"], point.get("n"), comment)
                line_counts[name].setdefault(line, {})
                line_counts[name][line][key] = line_counts[name][line].get(key, 0) + count
        if kind == "branch" or (kind == "line" and comment == "case"):
            key = (int(point["l"]), point.get("n"), comment)
            arms[name][key] = arms[name].get(key, 0) + count

    table = {}
    for name in files:
        # A file that the testbenches replace by a model of their own has no data.
        whole = [exclusion for exclusion in exclusions
                 if exclusion["file"] == name and exclusion["whole"]]
        if whole:
            for exclusion in whole:
                exclusion["used"] += 1
            table[name] = {"lines": (0, 0), "branches": (0, 0), "missed_lines": [],
                           "missed_branches": []}
            continue
        if not line_counts[name] and not arms[name] and has_logic(name):
            raise CoverageError("no coverage data for %s" % name)
        excluded = set()
        for exclusion in exclusions:
            if exclusion["file"] == name:
                hits = exclusion["lines"] & (set(line_counts[name]) |
                                             set(key[0] for key in arms[name]))
                exclusion["used"] += len(hits)
                excluded |= exclusion["lines"]
        lines = {line: all(count > 0 for count in counts.values())
                 for line, counts in line_counts[name].items() if line not in excluded}
        branches = {key: count > 0 for key, count in arms[name].items() if key[0] not in excluded}
        table[name] = {
            "lines": (sum(lines.values()), len(lines)),
            "branches": (sum(branches.values()), len(branches)),
            "missed_lines": sorted(line for line, hit in lines.items() if not hit),
            "missed_branches": sorted(key for key, hit in branches.items() if not hit),
        }
    return table


def cover_points(points):
    covers = {}
    for point in points:
        if point["t"] == "user":
            key = (point["f"], point["o"])
            covers[key] = covers.get(key, 0) + point["count"]
    return covers


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def ranges(numbers):
    out = []
    for number in numbers:
        if out and number == out[-1][1] + 1:
            out[-1][1] = number
        else:
            out.append([number, number])
    return ",".join(str(a) if a == b else "%d-%d" % (a, b) for a, b in out)


# REPORT
def main():
    parser = argparse.ArgumentParser(description="Line, branch and cover-point coverage.")
    parser.add_argument("data", help="merged verilator_coverage data file")
    parser.add_argument("--files", action="append",
                        help="RTL file list, repeatable (default: the four tops)")
    parser.add_argument("--exclusions", default=os.path.join(ROOT, "dv", "coverage_exclusions.txt"))
    parser.add_argument("--limit", type=float, default=90.0, help="percent, lines and branches")
    parser.add_argument("--details", action="store_true", help="list every missed line and arm")
    args = parser.parse_args()

    try:
        files = []
        listings = {}
        for listing in args.files or ["rtl/gd_codec.f", "rtl/gd_lbist.f", "rtl/gd_mbist.f",
                                       "rtl/gd_occ.f"]:
            listings[listing] = rtl_files(listing)
            files += [name for name in listings[listing] if name not in files]
        points = read_points(args.data)
        exclusions = read_exclusions(args.exclusions, files)
        table = measure(points, files, exclusions)
    except (CoverageError, OSError, ValueError, re.error) as error:
        print("coverage: %s" % error)
        return 1

    failed = False
    width = max(len(name) for name in files + list(listings))
    print("%-*s  %15s  %15s" % (width, "file", "lines", "branches"))
    line_sum = [0, 0]
    branch_sum = [0, 0]
    for name in files:
        row = table[name]
        for total, part in ((line_sum, row["lines"]), (branch_sum, row["branches"])):
            total[0] += part[0]
            total[1] += part[1]
        print("%-*s  %4d/%4d %5.1f%%  %4d/%4d %5.1f%%" % (
            width, name, row["lines"][0], row["lines"][1], percent(*row["lines"]),
            row["branches"][0], row["branches"][1], percent(*row["branches"])))
    line_total = percent(*line_sum)
    branch_total = percent(*branch_sum)
    print("%-*s  %4d/%4d %5.1f%%  %4d/%4d %5.1f%%" % (
        width, "total", line_sum[0], line_sum[1], line_total, branch_sum[0], branch_sum[1],
        branch_total))

    # PER FILE LIST
    # Every block must reach the limit on its own, so that a small block is not
    # carried by the larger ones.
    print()
    for listing, members in listings.items():
        lines = [sum(table[name]["lines"][index] for name in members) for index in (0, 1)]
        branches = [sum(table[name]["branches"][index] for name in members) for index in (0, 1)]
        print("%-*s  %4d/%4d %5.1f%%  %4d/%4d %5.1f%%" % (
            width, listing, lines[0], lines[1], percent(*lines), branches[0], branches[1],
            percent(*branches)))
        for kind, part in (("line", lines), ("branch", branches)):
            if percent(*part) < args.limit:
                print("FAIL %s coverage of %s %.1f%% below %.0f%%" % (
                    kind, listing, percent(*part), args.limit))
                failed = True

    if args.details:
        print()
        for name in files:
            row = table[name]
            if row["missed_lines"]:
                print("missed lines %s: %s" % (name, ranges(row["missed_lines"])))
            for line, column, comment in row["missed_branches"]:
                print("missed arm %s:%d col %s %s" % (name, line, column, comment))

    for exclusion in exclusions:
        if not exclusion["used"]:
            print("FAIL exclusion %s matches no coverage point" % exclusion["where"])
            failed = True

    covers = cover_points(points)
    print()
    print("cover points: %d" % len(covers))
    missed = sorted(key for key, count in covers.items() if count == 0)
    for source, label in sorted(covers):
        print("  %-40s %10d  %s" % (label, covers[(source, label)], source))
    if not covers:
        print("FAIL no cover point in the data")
        failed = True
    for source, label in missed:
        print("FAIL cover point %s (%s) not hit" % (label, source))
        failed = True

    if line_total < args.limit:
        print("FAIL line coverage %.1f%% below %.0f%%" % (line_total, args.limit))
        failed = True
    if branch_total < args.limit:
        print("FAIL branch coverage %.1f%% below %.0f%%" % (branch_total, args.limit))
        failed = True
    print("coverage %s: lines %.1f%%, branches %.1f%%, %d of %d cover points hit" % (
        "FAIL" if failed else "pass", line_total, branch_total, len(covers) - len(missed),
        len(covers)))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
