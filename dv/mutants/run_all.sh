#!/usr/bin/env bash
set -u
export PYTHONDONTWRITEBYTECODE=1

usage() {
  echo "usage: $0 [-j JOBS] [ID...]" >&2
  exit 2
}

root=$(cd "$(dirname "$0")/../.." && pwd)
here="$root/dv/mutants"
table="$here/table.csv"
out="$root/build/mutants"
jobs=$(nproc)

while getopts "j:h" option; do
  case $option in
    j) jobs=$OPTARG ;;
    *) usage ;;
  esac
done
shift $((OPTIND - 1))

ids=("$@")
if [ ${#ids[@]} -eq 0 ]; then
  mapfile -t ids < <(python3 -c 'import csv,sys; [print(r["id"]) for r in csv.DictReader(open(sys.argv[1]))]' "$table")
fi

# DISK
mkdir -p "$out"
free_bytes() {
  df --output=avail -B1 "$out" | tail -1 | tr -d ' '
}

# The unmutated copies stay to the end and take about 2.1 GB. Each job holds
# one mutant copy at a time, of up to 600 MB for the memory BIST.
need=$((${MUTANT_FREE_MB:-$((2100 + 600 * jobs))} * 1024 * 1024))
free=$(free_bytes)
echo "free space before the run: $free bytes"
if [ "$free" -lt "$need" ]; then
  echo "not enough disk: $free bytes free, $jobs jobs need $need (MUTANT_FREE_MB)" >&2
  exit 1
fi

# The size of the copies is sampled to report the peak.
(
  peak=0
  while :; do
    size=$(du -sm "$out" 2>/dev/null | cut -f1)
    [ "${size:-0}" -le $peak ] || peak=$size
    echo $peak >"$out/peak.txt"
    sleep 5
  done
) &
sampler=$!
trap 'kill $sampler 2>/dev/null' EXIT

# SNAPSHOT
# Every copy and every equivalence proof starts from this snapshot, so edits in
# the working tree during a run do not reach it.
rm -rf "$out/gold"
mkdir -p "$out/gold"
for folder in rtl dv doc; do
  cp -r "$root/$folder" "$out/gold/" || {
    echo "snapshot of $folder not made, disk full: $(free_bytes) bytes free" >&2
    exit 1
  }
done
export MUTANT_SOURCE="$out/gold"
export MUTANT_TABLE="$out/gold/dv/mutants/table.csv"
table="$MUTANT_TABLE"

# RUNS
# Each test command of the chosen rows first runs once on an unmutated copy,
# because a kill only counts when the same test passes without the fault, and
# its mutants start from that copy. A row starts as soon as the unmutated run
# of its test has ended, so the rows fill the jobs that the longer unmutated
# runs leave free. Rows start the longest first by their time in seconds.csv,
# and a row without one starts first.
cleans=$(python3 - "$table" "${ids[@]}" <<'EOF'
import csv, sys
rows = {r["id"]: r for r in csv.DictReader(open(sys.argv[1]))}
commands = sorted(set(r["test"] for r in rows.values()))
numbers = set(commands.index(rows[i]["test"]) for i in sys.argv[2:] if i in rows)
print(" ".join("clean_%d" % number for number in sorted(numbers)))
EOF
)
start=$(date +%s)
for name in $cleans; do
  rm -rf "$out/$name" "$out/$name.ended"
done
{
  for name in $cleans; do
    echo "--clean $name"
  done
  python3 - "$table" "$out/gold/dv/mutants/seconds.csv" "$out" "${ids[@]}" <<'EOF'
import csv, os, sys, time
table, times, out = sys.argv[1:4]
rows = {r["id"]: r for r in csv.DictReader(open(table))}
commands = sorted(set(r["test"] for r in rows.values()))
try:
    seconds = {r["id"]: float(r["seconds"]) for r in csv.DictReader(open(times))}
except (OSError, ValueError, KeyError):
    seconds = {}
wanted = [i for i in sys.argv[4:] if i in rows]
wanted.sort(key=lambda i: (-seconds.get(i, float("inf")), int(i)))


# A run killed before its exit trap leaves no end marker, so a started run
# whose process is gone has ended too, and its rows then fail on its copy.
def ended(clean):
    if os.path.exists(os.path.join(out, clean + ".ended")):
        return True
    if not os.path.isdir(os.path.join(out, clean)):
        return False
    for entry in os.listdir("/proc"):
        try:
            with open("/proc/%s/cmdline" % entry, "rb") as handle:
                words = handle.read().split(b"\0")
        except OSError:
            continue
        if b"--clean" in words and clean.encode() in words:
            return False
    return True


# The blank line of every pass ends this loop with a broken pipe when xargs
# has stopped reading, which it does after a run killed by a signal.
while wanted:
    status = {}
    for i in list(wanted):
        clean = "clean_%d" % commands.index(rows[i]["test"])
        if clean not in status:
            status[clean] = ended(clean)
        if status[clean]:
            print(i, flush=True)
            wanted.remove(i)
    if wanted:
        print(flush=True)
        time.sleep(2)
EOF
} | xargs -r -P "$jobs" -L 1 bash "$here/run.sh"
for name in $cleans; do
  bash "$here/run.sh" --prune "$name"
done
seconds=$(($(date +%s) - start))
kill $sampler
wait $sampler 2>/dev/null
echo "peak size of $out: $(cat "$out/peak.txt" 2>/dev/null) MB"
echo "free space after the run: $(free_bytes) bytes"

# RESULTS
python3 - "$table" "$out" "$seconds" "${ids[@]}" <<'EOF'
import csv, os, sys
table, out, seconds = sys.argv[1:4]
ids = sys.argv[4:]
rows = {r["id"]: r for r in csv.DictReader(open(table))}
commands = sorted(set(r["test"] for r in rows.values()))
needed = set(rows[name]["test"] for name in ids if name in rows)


def result(name):
    try:
        text = open(os.path.join(out, name, "result.txt")).read().rstrip("\n")
    except OSError:
        return ["no-result", "0", "-", "-", "run.sh did not finish, result.txt missing"]
    if not text:
        return ["no-result", "0", "-", "-", "result.txt empty"]
    fields = text.split("\t")
    return fields + [""] * (5 - len(fields))


clean = {}
for number, command in enumerate(commands):
    if command not in needed:
        continue
    outcome = result("clean_%d" % number)
    clean[command] = outcome[0] == "survived"
    if not clean[command]:
        print("unmutated copy fails: %s (%s)" % (command, outcome[0]))

passed = failed = waived = 0
records = []
for name in ids:
    if name not in rows:
        print("%s not in table" % name)
        failed += 1
        continue
    row = rows[name]
    outcome, elapsed, line, proof, detail = result(name)[:5]
    status = row["status"]
    good = False
    if not clean[row["test"]]:
        detail = "test fails on the unmutated copy"
    elif outcome == "killed":
        good = status != "equivalent"
        if status == "equivalent":
            detail = "killed, but marked equivalent"
    elif outcome == "survived":
        if status == "equivalent":
            good = proof == "pass"
            detail = "equivalence proof " + ("passed" if good else "failed")
        elif status == "waived":
            waived += 1
            good = bool(row["reason"].strip())
            detail = "waived: " + row["reason"]
        else:
            detail = "survivor, neither proved equivalent nor waived"
    elif outcome in ("no-build", "line-gone"):
        detail = "leaves the table: " + detail
    if good:
        passed += 1
    else:
        failed += 1
    verdict = "pass" if good else "FAIL"
    records.append([name, row["file"], line, row["unit"], outcome, status, proof, elapsed,
                    verdict, detail])
    print("%-3s %-22s %-5s %-9s %-10s %5s s  %s  %s" % (
        name, row["unit"], line, outcome, status or "-", elapsed, verdict, detail))

if waived > 2:
    print("%d rows waived, at most 2 are allowed" % waived)
    failed += 1

with open(os.path.join(out, "results.csv"), "w", newline="") as handle:
    writer = csv.writer(handle, lineterminator="\n")
    writer.writerow(["id", "file", "line", "unit", "result", "status", "proof", "seconds",
                     "verdict", "detail"])
    writer.writerows(records)
with open(os.path.join(out, "seconds.csv"), "w", newline="") as handle:
    writer = csv.writer(handle, lineterminator="\n")
    writer.writerow(["id", "seconds"])
    writer.writerows([record[0], record[7]] for record in records)
print("all rows in %s s" % seconds)
print("%d passed, %d failed" % (passed, failed))
sys.exit(1 if failed else 0)
EOF
