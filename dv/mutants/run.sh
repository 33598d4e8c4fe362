#!/usr/bin/env bash
set -u
export PYTHONDONTWRITEBYTECODE=1

usage() {
  echo "usage: $0 ID            apply table row ID to a copy and run its test" >&2
  echo "       $0 --clean NAME   run NAME's test command on an unmutated copy" >&2
  echo "       $0 --prune NAME   keep only the logs and the result of copy NAME" >&2
  exit 2
}

root=$(cd "$(dirname "$0")/../.." && pwd)
table=${MUTANT_TABLE:-$root/dv/mutants/table.csv}
source=${MUTANT_SOURCE:-$root}
limit=${MUTANT_TIMEOUT:-600}

# The generated C++ is compiled without optimization, which halves the build
# time of a mutant and leaves the simulation short.
export MAKEFLAGS="OPT_FAST=-O0"

# DISK
# Every copy holds its own builds and case files, so a copy keeps only its
# logs and its result once the row is written.
free_bytes() {
  df --output=avail -B1 "$root/build" | tail -1 | tr -d ' '
}

prune() {
  find "$1" -mindepth 1 ! -type d ! -name '*.log' ! -name result.txt -delete
  find "$1" -mindepth 1 -type d -empty -delete
}

clean=0
if [ $# -eq 2 ] && [ "$1" = "--prune" ]; then
  prune "$root/build/mutants/$2"
  exit
elif [ $# -eq 2 ] && [ "$1" = "--clean" ]; then
  clean=1
  id=$2
elif [ $# -eq 1 ] && [ "${1#-}" = "$1" ]; then
  id=$1
else
  usage
fi
copy="$root/build/mutants/$id"
start=$(date +%s)

# run_all.sh starts the rows of a test once this file marks the end of its
# unmutated run, whatever the outcome.
if [ $clean -eq 1 ]; then
  rm -f "$copy.ended"
  trap 'touch "$copy.ended"' EXIT
fi

# A mutant's copy is pruned once its result is written. The unmutated copies
# are pruned by run_all.sh after the last row, because the mutants reuse them.
# A step that ran out of disk fails the row with the free space, because it
# would otherwise fail its test like a kill.
finish() {
  local result=$1 line=$2 proof=$3 detail=$4
  local full
  full=$(grep -rlsE --include='*.log' 'No space left on device|Disk quota exceeded' "$copy" | head -1)
  if [ -n "$full" ]; then
    result=disk-full
    detail="disk full, see ${full#"$copy"/}, $(free_bytes) bytes free"
    echo "$id: $detail" >&2
  fi
  if ! printf '%s\t%s\t%s\t%s\t%s\n' "$result" "$(($(date +%s) - start))" "$line" "$proof" \
    "$detail" >"$copy/result.txt"; then
    rm -f "$copy/result.txt"
    prune "$copy"
    echo "$id: result not written, disk full: $(free_bytes) bytes free" >&2
    exit 1
  fi
  [ $clean -eq 1 ] || prune "$copy"
  exit 0
}

broken() {
  local reason="$1, $(free_bytes) bytes free"
  echo "$id: $reason" >&2
  prune "$copy"
  finish "$2" - - "$reason"
}

# COPY
rm -rf "$copy"
mkdir -p "$copy" || broken "copy not made" no-copy
for folder in rtl dv doc; do
  cp -r "$source/$folder" "$copy/" || broken "copy of $folder not made" no-copy
done

# ROW
# The line number only breaks a tie, because other edits move the lines. The
# nearest line whose text matches the old text is mutated.
fields=$(python3 - "$table" "$id" "$copy" "$clean" <<'EOF'
import csv, sys
table, wanted, copy, clean = sys.argv[1:]
rows = list(csv.DictReader(open(table)))
if clean == "1":
    tests = sorted(set(row["test"] for row in rows))
    number = int(wanted.rsplit("_", 1)[1])
    print("0\t%s" % tests[number])
    sys.exit(0)
for row in rows:
    if row["id"] != wanted:
        continue
    path = copy + "/" + row["file"]
    try:
        lines = open(path).read().split("\n")
    except OSError:
        print("gone\t%s" % row["test"])
        sys.exit(0)
    matches = [i for i, text in enumerate(lines)
               if row["old"] in (text.strip(), text.split("//", 1)[0].strip())]
    if not matches:
        print("gone\t%s" % row["test"])
        sys.exit(0)
    number = min(matches, key=lambda i: (abs(i + 1 - int(row["line"])), i))
    indent = lines[number][:len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + row["new"]
    open(path, "w").write("\n".join(lines))
    print("%d\t%s" % (number + 1, row["test"]))
    sys.exit(0)
sys.exit(4)
EOF
)
code=$?
if [ $code -eq 4 ]; then
  echo "$id is not in $table" >&2
  exit 2
elif [ $code -ne 0 ]; then
  broken "mutation not written" no-copy
fi
line=${fields%%$'\t'*}
test_command=${fields#*$'\t'}
status=$(python3 -c 'import csv,sys; print(next((r["status"] for r in csv.DictReader(open(sys.argv[1])) if r["id"] == sys.argv[2]), ""))' "$table" "$id")
if [ "$line" = "gone" ]; then
  finish line-gone - - "old text not found"
fi

# REUSE
# A mutant starts from the build and the vectors of its test on the unmutated
# copy, and its test stops at the first failure.
if [ $clean -eq 0 ]; then
  number=$(python3 -c 'import csv,sys; tests = sorted(set(r["test"] for r in csv.DictReader(open(sys.argv[1])))); print(tests.index(sys.argv[2]))' "$table" "$test_command")
  if [ -d "$root/build/mutants/clean_$number" ]; then
    export GD_REUSE_ROOT="$root/build/mutants/clean_$number"
  fi
  export GD_FAIL_FAST=1
fi

# ELABORATION
# A mutant that does not elaborate in both builds of every top that lists its file is no kill.
if [ $clean -eq 0 ]; then
  file=$(python3 -c 'import csv,sys; print(next(r["file"] for r in csv.DictReader(open(sys.argv[1])) if r["id"] == sys.argv[2]))' "$table" "$id")
  for top in gd_codec gd_lbist gd_mbist gd_occ; do
    grep -qx "$file" "$copy/rtl/$top.f" || continue
    builds=("-GM=9" "-GM=4")
    [ $top = gd_mbist ] && builds=("-GNMEM=4 -GADDR_W=11" "-GNMEM=2 -GADDR_W=5")
    [ $top = gd_occ ] && builds=("-GNDOM=4" "-GNDOM=2")
    for build in "${builds[@]}"; do
      name=$(echo "$build" | tr -d ' =G-')
      # shellcheck disable=SC2086
      if ! (cd "$copy" && verilator --lint-only -Wno-fatal -Wno-lint -Wno-style $build \
        -y dv/models --top-module $top -f rtl/$top.f) >"$copy/lint_${top}_$name.log" 2>&1; then
        finish no-build "$line" - "lint $top $build failed"
      fi
    done
  done
fi

# TEST
(cd "$copy" && timeout "$limit" bash -c "$test_command") >"$copy/test.log" 2>&1
code=$?
log="$copy/test.log"
if [ ! -s "$log" ]; then
  broken "test.log empty" no-result
elif [ $code -eq 124 ]; then
  result=time-out
  detail="no result after $limit s"
elif grep -qE '^build m[0-9] failed|^FAIL [^ ]*: (build failed|build [a-z0-9]+ failed|Verilator build|vector gen)' "$log"; then
  result=no-build
  detail=$(grep -m1 -E '^build m[0-9] failed|^FAIL ' "$log")
elif grep -qE 'time-out after|simulation time-out' "$log"; then
  result=time-out
  detail=$(grep -m1 -E 'time-out' "$log")
elif [ $code -ne 0 ] || grep -qE '^FAIL |^[^ ]+ +FAIL ' "$log"; then
  result=killed
  detail=$(grep -m1 -E '^FAIL |^[^ ]+ +FAIL ' "$log")
  [ -n "$detail" ] || detail="exit code $code"
elif grep -qE '^[1-9][0-9]* passed, 0 failed$|^PASS ' "$log"; then
  result=survived
  detail=""
else
  result=no-result
  detail="no PASS or FAIL line"
fi

# EQUIVALENCE PROOF
proof=-
if [ $clean -eq 0 ] && [ "$status" = "equivalent" ]; then
  proof=fail
  config="$root/dv/mutants/eqy/$id.eqy"
  ln -sfn "$source" "$copy/gold"
  if [ -f "$config" ] && (cd "$copy" && timeout "$limit" eqy -j 2 -f -d eqy "$config") \
    >"$copy/eqy.log" 2>&1 && grep -q 'Successfully proved designs equivalent' "$copy/eqy.log"; then
    proof=pass
  fi
fi

finish "$result" "$line" "$proof" "${detail:0:160}"
