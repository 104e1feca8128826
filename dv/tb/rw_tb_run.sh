#!/usr/bin/env bash
# =============================================================================
# rw_tb_run.sh
# Run the top-level tests and summarize
# =============================================================================
#
# Usage: rw_tb_run.sh <build dir> <size set>...
# Every set's simulator is <build dir>/<set>/Vrw_tb_top. Sets ending in _s3
# are three-socket builds and run the tests listed for all_s3 or for that
# set, the others run those listed for all or for the set. Case files named
# model_*.case are added as one test each on the two-socket sets. A test that
# crashes, times out or prints no verdict is a failure.
#
# With TB_SEEDS set, every random, hammer, reset and reload test of the list
# runs instead on TB_SEEDS seeds in the reduced sets and TB_SEEDS_FULL seeds
# in the full sets, whatever sets it is listed for. The n-th such line of
# the list takes seeds from TB_SEED_BASE + 1000 n + 1 up, so that tests with
# the same stimulus do not share their seeds. TB_ONLY, a regular expression,
# keeps only the lines whose names match, in a sweep each with the seeds it
# takes in the whole sweep. Case files named model_*.case are added only when
# TB_ONLY is empty.
#
# A line with +init_seed=N starts every flop and memory from random values
# drawn from seed N. The testbench then reseeds its stimulus from +seed, so
# a rerun with +verilator+rand+reset+0 has the same stimulus from zero. The
# sweep leaves these lines out, as their stimulus repeats other lines.

set -u

build=$1
shift
sets=("$@")
list=dv/tb/rw_tb_tests.txt
known=dv/tb/known_failures.txt
limit=${TB_TIMEOUT:-300}
jobs=${TB_JOBS:-2}
seeds=${TB_SEEDS:-}
seeds_full=${TB_SEEDS_FULL:-$seeds}
seed_base=${TB_SEED_BASE:-1000}
only=${TB_ONLY:-}

# -----------------------------------------------------------------------------
# Test table
# -----------------------------------------------------------------------------

runs=()
for set in "${sets[@]}"; do
  line=0
  group=all
  [[ "$set" == *_s3 ]] && group=all_s3
  while read -r name where args; do
    [[ -z "$name" || "$name" == \#* ]] && continue
    if [[ -n "$seeds" ]]; then
      three=all
      [[ "$where" == *_s3 ]] && three=all_s3
      [[ "$three" == "$group" ]] || continue
      [[ " $args " =~ \ \+test=(random|hammer|reset|reset_alone|reload)\  ]] || continue
      [[ " $args " == *" +init_seed="* ]] && continue
      line=$((line + 1))
      [[ -n "$only" && ! "$name" =~ $only ]] && continue
      count=$seeds
      [[ "$set" == full* ]] && count=$seeds_full
      for ((index = 1; index <= count; index++)); do
        seed=$((seed_base + 1000 * line + index))
        runs+=("$set|$name.$seed|$(sed 's/+seed=[0-9]*//' <<< "$args") +seed=$seed")
      done
      continue
    fi
    [[ "$where" != "$group" && "$where" != "$set" ]] && continue
    [[ -n "$only" && ! "$name" =~ $only ]] && continue
    runs+=("$set|$name|$args")
  done < "$list"
  [[ "$group" == all_s3 || -n "$seeds" || -n "$only" ]] && continue
  for file in dv/tests/cases/model_*.case; do
    [[ -e "$file" ]] || continue
    name=$(basename "$file" .case)
    runs+=("$set|$name|+test=case +case=$file")
  done
done

run_one() {
  local set name args seed init start log
  IFS='|' read -r set name args <<< "$1"
  seed=$(sed -n 's/.*+seed=\([0-9]*\).*/\1/p' <<< "$args")
  init=$(sed -n 's/.*+init_seed=\([0-9]*\).*/\1/p' <<< "$args")
  start="+verilator+seed+${seed:-1}"
  [[ -n "$init" ]] && start="+verilator+rand+reset+2 +verilator+seed+$init"
  log=$2/$set/$name.log
  timeout "$3" "$2/$set/Vrw_tb_top" $args $start \
    ${TB_COVERAGE:+"+verilator+coverage+file+$2/$set/$name.dat"} > "$log" 2>&1
  echo "exit $?" >> "$log"
}
export -f run_one

printf '%s\n' "${runs[@]}" | xargs -d '\n' -P "$jobs" -I{} bash -c 'run_one "$@"' _ {} "$build" "$limit"

# -----------------------------------------------------------------------------
# Verdicts
# -----------------------------------------------------------------------------

passed=0
failed=0
unexpected=0
declare -A test_pass test_fail
for run in "${runs[@]}"; do
  IFS='|' read -r set name args <<< "$run"
  log=$build/$set/$name.log
  test=$set/${name%.*}
  [[ -z "$seeds" ]] && test=$set/$name
  if grep -q "^TEST PASS" "$log" && grep -q "^exit 0$" "$log"; then
    echo "PASS $set/$name"
    passed=$((passed + 1))
    test_pass[$test]=$((${test_pass[$test]:-0} + 1))
  else
    reason=$(grep -m1 -E "ERROR|%Error|Assertion|TEST FAIL" "$log" | cut -c1-150)
    [[ -z "$reason" ]] && reason="no verdict ($(tail -n1 "$log"))"
    if grep -qE "^($set/)?${test#*/}([[:space:]]|$)" "$known"; then
      echo "FAIL $set/$name (known) $reason"
    else
      echo "FAIL $set/$name $reason"
      unexpected=$((unexpected + 1))
    fi
    failed=$((failed + 1))
    test_fail[$test]="${test_fail[$test]:-} ${name##*.}"
  fi
done

# Seed sweep summary, one line a test
if [[ -n "$seeds" ]]; then
  for test in $(printf '%s\n' "${runs[@]}" | cut -d'|' -f1,2 | sed 's/|/\//; s/\.[0-9]*$//' | sort -u); do
    fails=${test_fail[$test]:-}
    echo "SEEDS $test: ${test_pass[$test]:-0} passed, $(wc -w <<< "$fails") failed${fails:+ (seeds$fails)}"
  done
fi

echo "$passed passed, $failed failed"
[[ $unexpected -eq 0 ]]
