#!/usr/bin/env bash
set -u
export PYTHONDONTWRITEBYTECODE=1

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
build=${BUILD:-$root/build/mbist_seeds}
mkdir -p "$build"
build=$(cd "$build" && pwd)
base=${MBIST_SEED:-1}
seed_count=${MBIST_SEEDS:-10}
case_count=${MBIST_RANDOM:-200}
suite_builds=${MBIST_BUILDS:-full reduced}
started=$(date +%s)
tab=$'\t'

# run.sh keys its build folders on MAKEFLAGS, which holds the make command line,
# so it is cleared to keep a new seed or case count from rebuilding the testbenches.
unset MAKEFLAGS MFLAGS MAKELEVEL

# Every call below keeps the testbenches and case files of the call before it
# while their sources are unchanged (KEPT BUILDS in run.sh), so Verilator and the
# model run once per sweep instead of once per seed.
export MBIST_REUSE_BUILD=1

# SEEDS
# The suite runs on the seeds after the base, so the base seed 1 of CI is not
# repeated. The random cases take the seeds from 1000 times the base and are
# simulated on the base seed.
suite_seeds=$(seq $((base + 1)) $((base + seed_count)))
first_case=$((base * 1000))
cases="$build/random"
results="$build/results"
rm -rf "$results" "$cases"
mkdir -p "$results"
: >"$results/all.txt"
echo "suite: seeds $(echo $suite_seeds), builds $suite_builds"
echo "random cases: seeds $first_case to $((first_case + case_count - 1)), simulation seed $base"
echo "  a case is written again by python3 dv/model/mb_random.py --first SEED --count 1 -o FOLDER"
echo "  and run by MBIST_CASES=FOLDER SEED=$base bash dv/mbist/run.sh mbist_rnd_"

# Keeps the result lines of one run.sh call, each tagged with its seed. A call
# that ends with an error but no FAIL line adds one of its own.
collect() {
  local tag=$1 code=$2 log=$3
  local lines="$build/sim/results.txt"
  if [ -f "$lines" ]; then
    sed "s/^/$tag$tab/" "$lines" >>"$results/all.txt"
  fi
  if [ "$code" -ne 0 ] && ! grep -q '^FAIL' "$lines" 2>/dev/null; then
    printf '%s\tFAIL run.sh: exit code %s, see %s\n' "$tag" "$code" "$log" >>"$results/all.txt"
  fi
}

# SUITE
for seed in $suite_seeds; do
  rm -f "$build/sim/results.txt"
  log="$results/suite_$seed.log"
  MBIST_BUILDS=$suite_builds SEED=$seed BUILD="$build/sim" bash "$here/run.sh" >"$log" 2>&1
  collect "seed $seed" $? "$log"
  echo "seed $seed: $(grep -c "^seed $seed${tab}PASS" "$results/all.txt") passed," \
    "$(grep -c "^seed $seed${tab}FAIL" "$results/all.txt") failed"
done

# RANDOM CASES
log="$results/random.log"
if (cd "$root" && python3 dv/model/mb_random.py --first "$first_case" --count "$case_count" -o "$cases") \
  >"$log" 2>&1; then
  grep -E '^[a-z_]+: [0-9]+ cases' "$log" | sed 's/^/  /'
  rm -f "$build/sim/results.txt"
  MBIST_BUILDS="full reduced" MBIST_CASES=$cases SEED=$base BUILD="$build/sim" \
    bash "$here/run.sh" mbist_rnd_ >>"$log" 2>&1
  collect "seed $base" $? "$log"
  ran=$(grep -c "${tab}[A-Z]* mbist_rnd_" "$results/all.txt")
  if [ "$ran" -ne "$case_count" ]; then
    printf 'seed %s\tFAIL random cases: %s of %s have a result, see %s\n' "$base" "$ran" \
      "$case_count" "$log" >>"$results/all.txt"
  fi
else
  printf 'seed %s\tFAIL random cases: the case writer failed, see %s\n' "$base" "$log" \
    >>"$results/all.txt"
fi
echo "random cases: $(grep -c "${tab}PASS mbist_rnd_" "$results/all.txt") passed," \
  "$(grep -c "${tab}FAIL mbist_rnd_" "$results/all.txt") failed"

# SUMMARY
passed=$(grep -c "${tab}PASS" "$results/all.txt")
failed=$(grep -c "${tab}FAIL" "$results/all.txt")
grep "${tab}FAIL" "$results/all.txt" | awk -F'\t' '{print $2 " (" $1 ")"}'
seconds=$(($(date +%s) - started))
printf 'wall time %d min %02d s\n' $((seconds / 60)) $((seconds % 60))
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ] && [ "$passed" -gt 0 ]
