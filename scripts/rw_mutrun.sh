#!/usr/bin/env bash
# =============================================================================
# rw_mutrun.sh
# Apply each mutant to a copy and run its test
# =============================================================================

set -u

table=${MUT_TABLE:-dv/mutants/mutants.tsv}
waivers=dv/mutants/waivers.tsv
work=${MUT_BUILD:-build/mut}
base_build=${MUT_BASE_BUILD:-$work/base}
limit=${MUT_TIMEOUT:-1800}
jobs=${MUT_JOBS:-1}
tb_jobs=${MUT_TB_JOBS:-1}
export table work base_build limit tb_jobs

# A mutated copy builds once and runs a few short tests, so its simulator
# is compiled without optimization. The baseline builds the same way, so the
# copies take its unchanged objects from the object cache.
mut_opt=${MUT_TB_OPT:--O0}
export mut_opt

[[ -f $table ]] || { echo "mutants: $table not found"; exit 1; }
mkdir -p "$work"
work=$(cd "$work" && pwd)
mkdir -p "$base_build"
base_build=$(cd "$base_build" && pwd)

# -----------------------------------------------------------------------------
# Helpers
# -----------------------------------------------------------------------------

# Copy of the working tree without build output and history
copy_tree() {
  mkdir -p "$1"
  rsync -a --delete --exclude=/build/ --exclude=/.git/ ./ "$1/"
}

# A row's test field holds one or more make commands separated by ';'
split_tests() {
  tr ';' '\n' <<< "$1" | sed -E 's/^[[:space:]]+|[[:space:]]+$//g; /^$/d; /^make /!s/^/make /'
}

# Run one make command in a tree and build folder, free of this make's flags
run_cmd() {
  (cd "$1" && env -u MAKEFLAGS -u MAKELEVEL -u MFLAGS BUILD="$2" TB_JOBS="$tb_jobs" \
    ${5:+TB_OPT="$5"} timeout -k 30 "$limit" bash -c "$3") > "$4" 2>&1
  echo "exit $?" >> "$4"
}

base_log() {
  echo "$work/base_$(printf '%s' "$1" | md5sum | cut -c1-12).log"
}

# Names of failing tests, and the failed count of every summary line
failed_names() {
  grep -hE '^(TEST )?FAIL\b' "$@" | sed -E 's/^(TEST )?FAIL:? *([^ :]*).*/\2/' | sort -u
}

failed_counts() {
  sed -nE 's/^[0-9]+ passed, ([0-9]+) failed.*/\1/p' "$@"
}

# A bench that does not build reports its tests as failed, so its build
# message is looked for first
build_error() {
  grep -qE '^build of the .* bench failed|Vrw_\w+\] Error' "$@"
}

# A command judges only if it printed a summary and was not cut off
judged() {
  ! grep -q '^exit 124$' "$1" && ! build_error "$1" && [[ -n $(failed_counts "$1") ]]
}

# More failures than the baseline in any summary line
more_failed() {
  paste <(failed_counts "$1") <(failed_counts "$2") |
    awk '$1 > $2 + 0 { more = 1 } END { exit !more }'
}

export -f copy_tree split_tests run_cmd base_log failed_names failed_counts \
  build_error judged more_failed

# -----------------------------------------------------------------------------
# Jobs
# -----------------------------------------------------------------------------

# The baseline runs every distinct command once, in the working tree, so a
# test binary that the suite has already built is reused by a top-level
# test, and a unit bench is built by its first command only. Later commands
# on the same bench skip the build (UNIT_BENCHES empty) and run its binary.
run_base() {
  local cmd bench bin built=" "
  while IFS= read -r cmd; do
    # A bench that make test built from the current sources is not built again
    bench=$(sed -nE 's/.*test-unit-([a-z]+).*/\1/p' <<< "$cmd")
    bin="$base_build/unit/$bench/obj/Vrw_${bench}_tb"
    if [[ -n $bench && -x $bin && -z $(find rtl dv/unit -newer "$bin" -print -quit) ]]; then
      built+="$bench "
    fi
    if [[ -n $bench && $built == *" $bench "* ]]; then
      run_cmd . "$base_build" "$cmd UNIT_BENCHES=" "$(base_log "$cmd")" "$mut_opt"
    else
      run_cmd . "$base_build" "$cmd" "$(base_log "$cmd")" "$mut_opt"
    fi
    [[ -n $bench ]] && built+="$bench "
  done < "$work/base.cmds"
}

# One mutant: copy, edit the line, build and run its commands in the copy
run_row() {
  local id unit class file line old new test dir text cmd index
  IFS=$'\t' read -r id unit class file line old new test <<< "$1"
  dir=$work/$id
  rm -f "$work/$id".*
  copy_tree "$dir"

  text=$(sed -n "${line}p" "$dir/$file" | sed -E 's/^[[:space:]]+|[[:space:]]+$//g')
  if [[ "$text" != "$old" ]]; then
    echo "not run (line $line of $file changed)" > "$work/$id.moved"
    rm -rf "$dir"
    return
  fi
  OLD=$old NEW=$new awk -v n="$line" \
    'NR == n { i = index($0, ENVIRON["OLD"]);
               $0 = substr($0, 1, i - 1) ENVIRON["NEW"] substr($0, i + length(ENVIRON["OLD"])) }
     { print }' "$dir/$file" > "$dir/$file.mut" && mv "$dir/$file.mut" "$dir/$file"

  index=0
  while IFS= read -r cmd; do
    index=$((index + 1))
    run_cmd "$dir" build "$cmd" "$work/$id.$index.log" "$mut_opt"
  done < <(split_tests "$test")
  [[ -n ${MUT_KEEP:-} ]] || rm -rf "$dir"
}

export -f run_base run_row

# -----------------------------------------------------------------------------
# Rows
# -----------------------------------------------------------------------------

# Arguments pick rows by id or unit
mapfile -t rows < <(grep -vE '^#|^[[:space:]]*$' "$table" |
  awk -F'\t' -v pick="$*" '$1 != "id" && (pick == "" || index(" " pick " ", " " $1 " ") ||
                                          index(" " pick " ", " " $2 " "))')
[[ ${#rows[@]} -gt 0 ]] || { echo "mutants: no row selected"; exit 1; }

printf '%s\n' "${rows[@]}" | cut -f8 | while IFS= read -r test; do
  split_tests "$test"
done | sort -u > "$work/base.cmds"

# The baseline goes first in the queue and runs beside the mutants. Rows on
# the unit benches come next, so the baseline's top-level build has filled
# the object cache before the first top-level row builds.
start=$SECONDS
{
  echo base
  printf '%s\n' "${rows[@]}" | awk -F'\t' '$8 !~ /test-top/'
  printf '%s\n' "${rows[@]}" | awk -F'\t' '$8 ~ /test-top/'
} | xargs -d '\n' -P "$jobs" -I{} bash -c \
  'if [[ "$1" == base ]]; then run_base; else run_row "$1"; fi' _ {}

# -----------------------------------------------------------------------------
# Verdicts
# -----------------------------------------------------------------------------

# A command that cannot run unmutated cannot judge a mutant
declare -A base_ok=()
while IFS= read -r cmd; do
  if judged "$(base_log "$cmd")"; then
    base_ok[$cmd]=1
  else
    echo "baseline of '$cmd' did not run, see $(base_log "$cmd")"
  fi
done < "$work/base.cmds"

# Only a failure that the unmutated tree does not show kills a mutant, so
# the suite's known failures never count
verdict() {
  local id=$1 test=$2 cmd index=0 log base any=0 all=1
  [[ -f $work/$id.moved ]] && { cat "$work/$id.moved"; return; }
  while IFS= read -r cmd; do
    index=$((index + 1))
    log=$work/$id.$index.log
    base=$(base_log "$cmd")
    if [[ -z ${base_ok[$cmd]:-} ]]; then
      all=0
      continue
    fi
    if judged "$log"; then
      if [[ -n $(comm -13 <(failed_names "$base") <(failed_names "$log")) ]] ||
         more_failed "$log" "$base"; then
        any=1
      fi
    elif build_error "$log"; then
      echo "not run (build error)"
      return
    else
      all=0
    fi
  done < <(split_tests "$test")
  if [[ $any -eq 1 ]]; then
    echo killed
  elif [[ $all -eq 1 ]]; then
    echo survived
  else
    echo "not run (no result)"
  fi
}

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
  IFS=$'\t' read -r id _ _ _ _ _ _ test <<< "$row"
  result=$(verdict "$id" "$test")
  if [[ $result == survived && -n ${waived[$id]:-} ]]; then
    result="survived, waived"
    excused=$((excused + 1))
  fi
  case $result in
    killed)    killed=$((killed + 1)) ;;
    survived)  survived=$((survived + 1)) ;;
    not\ run*) not_run=$((not_run + 1)) ;;
  esac
  printf '%-6s %-6s %s\n' "$id" "$(cut -f2 <<< "$row")" "$result"
done

echo "$killed killed, $survived survived, $excused waived, $not_run not run" \
  "in $((SECONDS - start)) s"
[[ $survived -eq 0 && $not_run -eq 0 ]]
