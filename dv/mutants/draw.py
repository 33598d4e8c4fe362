#!/usr/bin/env python3
import csv
import hashlib
import os
import re
import subprocess
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
FILE_LIST = os.path.join(ROOT, "rtl", "gd_codec.f")
TABLE = os.path.join(ROOT, "dv", "mutants", "table.csv")
SOURCE = os.path.join(ROOT, "build", "mutants", "random_source")
SEED = b"gd scan codec mutants"
ROWS = 30
FIELDS = ["id", "file", "line", "old", "new", "unit", "test", "status", "reason"]
USAGE = """usage: draw.py                        draw the first 30 rows
       draw.py --add N [--list F.f]   append N rows not yet in the table, from the
                                      files of list F.f that the codec list lacks"""

UNIT_TESTS = {
    "gd_stream_fe": "bash dv/unit/fe_dec/run.sh",
    "gd_index_payload": "bash dv/unit/fe_dec/run.sh",
    "gd_index_dec": "bash dv/unit/fe_dec/run.sh",
    "gd_diag_decoder": "bash dv/mutants/diag_m4.sh",
    "gd_mb_bira": "bash dv/unit/mb_bira/run.sh",
}
TOP_TEST = "python3 dv/run_tests.py --m 4 -j 2 m4 random_clean_s4"
LBIST_TEST = "LBIST_BUILDS=4 bash dv/lbist/run.sh m4"
MBIST_TEST = "MBIST_BUILDS=reduced bash dv/mbist/run.sh"
OCC_TEST = "OCC_BUILDS=2 bash dv/occ/run.sh"
LIST_TESTS = {"rtl/gd_lbist.f": LBIST_TEST, "rtl/gd_mbist.f": MBIST_TEST, "rtl/gd_occ.f": OCC_TEST}

# The testbenches replace the reduced build's storage array by a fault-injecting model, so no
# simulation can see a fault in it.
NOT_DRAWN = {"rtl/gd_mb_array.v"}

# The cell instances that the clock wrappers take under SYNTHESIS are never simulated.
NOT_SIMULATED = "SYNTHESIS"
DIRECTIVE = re.compile(r"^\s*`(ifdef|ifndef|elsif|else|endif)\b\s*(\w*)")

SKIP = re.compile(
    r"^\s*($|//|`|\.|\)|input\b|output\b|inout\b|wire\b|reg\b|logic\b|"
    r"localparam\b|parameter\b|integer\b|genvar\b|module\b|endmodule\b|"
    r"function\b|endfunction\b|task\b|endtask\b|generate\b|endgenerate\b|"
    r"begin\b|end\b|endcase\b|default\s*:\s*;|else\s*(begin)?\s*$)")
CONTROL = re.compile(
    r"\bif\s*\(|\bcase\s*\(|state|valid|ready|count|_cnt|ptr|pointer|occ|"
    r"credit|room|full|empty|busy|open|stop|close|take|pend|"
    r"fire|done|held|join|lost|slot|burst|settle|watchdog|_ack\b|_req\b")
ASSIGN = re.compile(r"^\s*[\w\[\]:.+\-{}, ]+?\s*<=")


# FAULT OPERATORS
def swap(pattern, table):
    def apply(text, start):
        for match in re.finditer(pattern, text):
            if match.start() < start:
                continue
            return (text[:match.start()] + table[match.group(0)] +
                    text[match.end():])
        return None
    return apply


def compare_lt(text, start):
    for match in re.finditer(r"(?<![<=!>])(<=|<)(?![<=])", text):
        if match.start() < start:
            continue
        new = "<" if match.group(0) == "<=" else "<="
        return text[:match.start()] + new + text[match.end():]
    return None


def remove_not(text, start):
    match = re.search(r"~(?!\^)|!(?!=)", text[start:])
    if match is None:
        return None
    at = start + match.start()
    return text[:at] + text[at + 1:]


def constant(text, start):
    for match in re.finditer(r"\b(\d+)'([bdh])([0-9a-fA-F_]+)\b|(?<![\w'\[:])(\d+)(?![\w'\]:])",
                             text):
        if match.start() < start:
            continue
        if match.group(1):
            size = int(match.group(1))
            base = {"b": 2, "d": 10, "h": 16}[match.group(2)]
            value = int(match.group(3).replace("_", ""), base)
            value = value + 1 if value + 1 < (1 << size) else value - 1
            digits = {2: "b", 10: "d", 16: "h"}[base]
            form = {2: "{:b}", 10: "{:d}", 16: "{:x}"}[base]
            new = "%d'%s%s" % (size, digits, form.format(value))
        else:
            new = str(int(match.group(4)) + 1)
        return text[:match.start()] + new + text[match.end():]
    return None


def invert_if(text, start):
    match = re.search(r"\bif\s*\((.*)\)", text[start:])
    if match is None:
        return None
    inner = match.group(1)
    depth = 0
    for i, char in enumerate(inner):
        depth += {"(": 1, ")": -1}.get(char, 0)
        if depth < 0:
            inner = inner[:i]
            break
    at = start + match.start(1)
    return text[:at] + "!(" + inner + ")" + text[at + len(inner):]


OPERATORS = [
    ("eq", swap(r"==|!=", {"==": "!=", "!=": "=="})),
    ("lt", compare_lt),
    ("add", swap(r"(?<![+\-\[:])[+\-](?![+\-:=>])", {"+": "-", "-": "+"})),
    ("and", swap(r"&&|\|\||(?<![&|])[&|](?![&|])",
                 {"&&": "||", "||": "&&", "&": "|", "|": "&"})),
    ("not", remove_not),
    ("const", constant),
    ("cond", invert_if),
]


def code_part(text):
    return text.split("//", 1)[0].rstrip()


def faults(text):
    """Every operator that applies to the line, as (name, new text)."""
    code = code_part(text)
    start = 0
    match = ASSIGN.match(code)
    if match:
        start = match.end()

    # A changed loop header does not elaborate, so only the body is mutated.
    header = re.match(r"\s*for\s*\(([^()]|\([^()]*\))*\)", code)
    if header:
        start = header.end()
        body = ASSIGN.match(code[start:])
        if body:
            start += body.end()
    found = []
    for name, operator in OPERATORS:
        new = operator(code, start)
        if new is not None and new != code:
            found.append((name, new + text[len(code):]))
    return found


# DRAW
def rtl_files(listing=FILE_LIST):
    files = []
    for line in open(listing):
        line = line.strip()
        if line and not line.startswith("+") and not line.startswith("//"):
            files.append(line)
    return files


def random_source():
    os.makedirs(os.path.dirname(SOURCE), exist_ok=True)
    with open(SOURCE, "wb") as handle:
        for block in range(1 << 14):
            handle.write(hashlib.sha256(SEED + block.to_bytes(4, "big")).digest())


def shuffled(lines):
    result = subprocess.run(["shuf", "--random-source=" + SOURCE],
                            input="\n".join(lines) + "\n", text=True,
                            capture_output=True, check=True)
    return result.stdout.split("\n")[:-1]


def simulated_lines(lines):
    """Whether each line is compiled with NOT_SIMULATED undefined."""
    frames = []
    flags = []
    for text in lines:
        match = DIRECTIVE.match(text)
        if match:
            kind, name = match.groups()
            if kind in ("ifdef", "ifndef"):
                frames.append([name == NOT_SIMULATED, kind == "ifdef"])
            elif frames and kind == "elsif":
                frames[-1] = [name == NOT_SIMULATED, True]
            elif frames and kind == "else":
                frames[-1][1] = not frames[-1][1]
            elif frames:
                frames.pop()
        flags.append(not any(named and defined for named, defined in frames))
    return flags


def candidates(files):
    control = []
    data = []
    for path in files:
        lines = open(os.path.join(ROOT, path)).read().split("\n")
        for number, (text, simulated) in enumerate(zip(lines, simulated_lines(lines)), 1):
            if not simulated or SKIP.match(text) or not faults(text):
                continue
            key = "%s:%d" % (path, number)
            (control if CONTROL.search(code_part(text)) else data).append(key)
    return control, data


def row_for(key):
    path, number = key.rsplit(":", 1)
    text = open(os.path.join(ROOT, path)).read().split("\n")[int(number) - 1]
    options = faults(text)
    pick = int(hashlib.sha256(key.encode()).hexdigest(), 16) % len(options)
    unit = os.path.splitext(os.path.basename(path))[0]
    return {"file": path, "line": number, "old": text.strip(),
            "new": options[pick][1].strip(), "unit": unit,
            "test": UNIT_TESTS.get(unit, LIST_FILES.get(path, TOP_TEST))}


LIST_FILES = {}


def main():
    add = None
    files = rtl_files()
    if len(sys.argv) in (3, 5) and sys.argv[1] == "--add":
        add = int(sys.argv[2])
        if len(sys.argv) == 5:
            if sys.argv[3] != "--list":
                sys.exit(USAGE)
            listing = sys.argv[4]
            files = [path for path in rtl_files(os.path.join(ROOT, listing))
                     if path not in files and path not in NOT_DRAWN]
            LIST_FILES.update((path, LIST_TESTS.get(listing, TOP_TEST)) for path in files)
    elif len(sys.argv) != 1:
        sys.exit(USAGE)

    missing = [path for path in files if not os.path.exists(os.path.join(ROOT, path))]
    if missing:
        sys.exit("missing RTL files: " + " ".join(missing))

    rows = []
    if os.path.exists(TABLE):
        if add is None:
            sys.exit("table.csv exists; later draws only add rows (--add N)")
        rows = list(csv.DictReader(open(TABLE)))
    elif add is not None:
        sys.exit("no table.csv yet; draw the first rows without --add")

    random_source()
    control, data = candidates(files)
    control = shuffled(control)
    data = shuffled(data)
    taken = {(row["file"], row["old"]) for row in rows}
    wanted = ROWS if add is None else add
    next_id = 1 + max([int(row["id"]) for row in rows] or [0])

    new_rows = []
    queues = [control, data]
    turn = 0
    while len(new_rows) < wanted and (control or data):
        queue = queues[turn % 2] or queues[(turn + 1) % 2]
        turn += 1
        row = row_for(queue.pop(0))
        if (row["file"], row["old"]) in taken:
            continue
        taken.add((row["file"], row["old"]))
        row["id"] = next_id
        next_id += 1
        new_rows.append(row)

    with open(TABLE, "a" if rows else "w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS, lineterminator="\n")
        if not rows:
            writer.writeheader()
        writer.writerows(new_rows)
    print("%d rows added to %s" % (len(new_rows), os.path.relpath(TABLE, ROOT)))


if __name__ == "__main__":
    main()
