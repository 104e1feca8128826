#!/usr/bin/env bash
# =============================================================================
# rw_mutrun.sh
# Apply each mutant to a copy and run its test
# =============================================================================

set -u

table=dv/mutants/mutants.tsv
waivers=dv/mutants/waivers.tsv
work=${MUT_BUILD:-build/mut}
limit=${MUT_TIMEOUT:-900}
jobs=${MUT_JOBS:-1}
export table work limit

[[ -f $table ]] || { echo "mutants: $table not found"; exit 1; }
mkdir -p "$work"

# -----------------------------------------------------------------------------
# Helpers
# -----------------------------------------------------------------------------

# Copy of the working tree without build output and history
copy_tree() {
  mkdir -p "$1"
  rsync -a --delete --exclude=/build/ --exclude=/.git/ ./ "$1/"
}

# Run a test line inside a copy, free of this make's flags
run_test() {
  local cmd=$2
  [[ $cmd == make\ * ]] || cmd="make $cmd"
  (cd "$1" && env -u MAKEFLAGS -u MAKELEVEL -u MFLAGS BUILD=build \
    timeout -k 30 "$limit" bash -c "$cmd") > "$3" 2>&1
  echo "exit $?" >> "$3"
}

# Names of failing tests, and the failed count of every summary line
failed_names() {
  grep -E '^(TEST )?FAIL\b' "$1" | sed -E 's/^(TEST )?FAIL:? *([^ :]*).*/\2/' | sort -u
}

failed_counts() {
  sed -nE 's/^[0-9]+ passed, ([0-9]+) failed.*/\1/p' "$1"
}

# A bench that does not build reports its tests as failed, so its build
# message is looked for first
build_error() {
  grep -qE '^build of the .* bench failed|Vrw_\w+\] Error' "$1"
}

# More failures than the baseline in any summary line
more_failed() {
  paste <(failed_counts "$1") <(failed_counts "$2") |
    awk '$1 > $2 + 0 { more = 1 } END { exit !more }'
}

export -f copy_tree run_test failed_names failed_counts build_error more_failed

# -----------------------------------------------------------------------------
# One mutant
# -----------------------------------------------------------------------------

run_row() {
  local id unit class file line old new test dir log text base
  IFS=$'\t' read -r id unit class file line old new test <<< "$1"
  dir=$work/$id
  log=$work/$id.log
  copy_tree "$dir"

  text=$(sed -n "${line}p" "$dir/$file" | sed -E 's/^[[:space:]]+|[[:space:]]+$//g')
  if [[ "$text" != "$old" ]]; then
    echo "not run (line $line of $file changed)" > "$work/$id.result"
    rm -rf "$dir"
    return
  fi
  OLD=$old NEW=$new awk -v n="$line" \
    'NR == n { i = index($0, ENVIRON["OLD"]);
               $0 = substr($0, 1, i - 1) ENVIRON["NEW"] substr($0, i + length(ENVIRON["OLD"])) }
     { print }' "$dir/$file" > "$dir/$file.mut" && mv "$dir/$file.mut" "$dir/$file"

  # Only a failure that the unmutated copy does not show kills the mutant.
  # Known failures of the suite therefore never count.
  run_test "$dir" "$test" "$log"
  base=$work/base/$(printf '%s' "$test" | md5sum | cut -c1-12).log
  if grep -q '^exit 124$' "$log"; then
    echo "not run (time-out)" > "$work/$id.result"
  elif build_error "$log"; then
    echo "not run (build error)" > "$work/$id.result"
  elif [[ -n $(comm -13 <(failed_names "$base") <(failed_names "$log")) ]] ||
       more_failed "$log" "$base"; then
    echo "killed" > "$work/$id.result"
  elif grep -q '^exit 0$' "$log" || [[ -n $(failed_counts "$base") &&
       $(failed_counts "$log" | wc -l) -ge $(failed_counts "$base" | wc -l) ]]; then
    echo "survived" > "$work/$id.result"
  else
    echo "not run (build error or no result)" > "$work/$id.result"
  fi
  [[ -n ${MUT_KEEP:-} ]] || rm -rf "$dir"
}
export -f run_row

# -----------------------------------------------------------------------------
# Rows, baselines, runs
# -----------------------------------------------------------------------------

# Arguments pick rows by id or unit
mapfile -t rows < <(grep -vE '^#|^[[:space:]]*$' "$table" |
  awk -F'\t' -v pick="$*" '$1 != "id" && (pick == "" || index(" " pick " ", " " $1 " ") ||
                                          index(" " pick " ", " " $2 " "))')
[[ ${#rows[@]} -gt 0 ]] || { echo "mutants: no row selected"; exit 1; }

# Each distinct test runs once unmutated. A test that cannot run there
# cannot judge a mutant, so its rows are reported as not run.
copy_tree "$work/base/tree"
declare -A base_ok=()
while IFS= read -r test; do
  base=$work/base/$(printf '%s' "$test" | md5sum | cut -c1-12).log
  run_test "$work/base/tree" "$test" "$base"
  if { grep -q '^exit 0$' "$base" || [[ -n $(failed_counts "$base") ]]; } &&
     ! build_error "$base" && ! grep -q '^exit 124$' "$base"; then
    base_ok[$test]=1
  else
    echo "baseline of '$test' did not run, see $base"
  fi
done < <(printf '%s\n' "${rows[@]}" | cut -f8 | sort -u)

rm -f "$work"/*.result
for row in "${rows[@]}"; do
  IFS=$'\t' read -r id _ _ _ _ _ _ test <<< "$row"
  [[ -n ${base_ok[$test]:-} ]] || echo "not run (baseline)" > "$work/$id.result"
done
printf '%s\n' "${rows[@]}" | while IFS= read -r row; do
  [[ -f $work/$(cut -f1 <<< "$row").result ]] || printf '%s\n' "$row"
done | xargs -d '\n' -P "$jobs" -I{} bash -c 'run_row "$1"' _ {}

# -----------------------------------------------------------------------------
# Waivers and summary
# -----------------------------------------------------------------------------

declare -A waived=()
if [[ -f $waivers ]]; then
  while IFS=$'\t' read -r id reason; do
    [[ -z $id || $id == id || $id == \#* ]] && continue
    [[ -n ${reason// /} ]] || { echo "mutants: waiver $id has no reason"; exit 1; }
    waived[$id]=$reason
  done < "$waivers"
fi
[[ ${#waived[@]} -le 2 ]] || { echo "mutants: more than two waivers"; exit 1; }

killed=0
survived=0
excused=0
not_run=0
for row in "${rows[@]}"; do
  id=$(cut -f1 <<< "$row")
  result=$(cat "$work/$id.result" 2> /dev/null || echo "not run (no result)")
  if [[ $result == survived && -n ${waived[$id]:-} ]]; then
    result="survived, waived"
    excused=$((excused + 1))
  fi
  case $result in
    killed)   killed=$((killed + 1)) ;;
    survived) survived=$((survived + 1)) ;;
    not\ run*) not_run=$((not_run + 1)) ;;
  esac
  printf '%-6s %s\n' "$id" "$result"
done

echo "$killed killed, $survived survived, $excused waived, $not_run not run"
[[ $survived -eq 0 && $not_run -eq 0 ]]
