#!/usr/bin/env bash
# ============================================================================
# run.sh : apply the mutants to copies and run their tests
# ============================================================================

set -uo pipefail
cd "$(dirname "$0")/../.."
repo=$PWD

usage() {
  echo "usage: dv/mutants/run.sh [--build DIR] [--jobs N] [--timeout SECONDS]" \
    "[--check] [--no-baseline] [--keep] [--coverage] [--table FILE] [ID...]" >&2
  exit 2
}

# ----------------------------------------------------------------------------
# Options
# ----------------------------------------------------------------------------

build_root=build/mutants
jobs=${JOBS:-$(($(nproc) - 1))}
timeout_seconds=900
check_only=0
baseline=1
keep=0
coverage=0
table=dv/mutants/mutants.tsv
waiver_file=dv/mutants/waivers.txt

while (($#)); do
  case $1 in
    --build) build_root=$2; shift 2 ;;
    --jobs) jobs=$2; shift 2 ;;
    --timeout) timeout_seconds=$2; shift 2 ;;
    --check) check_only=1; shift ;;
    --no-baseline) baseline=0; shift ;;
    --keep) keep=1; shift ;;
    --coverage) coverage=1; shift ;;
    --table) table=$2; shift 2 ;;
    -*) usage ;;
    *) break ;;
  esac
done
((jobs >= 1)) || jobs=1
selected=("$@")
build_root=$(realpath -m "$build_root")

for tool in verilator timeout awk g++; do
  command -v "$tool" >/dev/null || { echo "mutants: $tool not found on PATH" >&2; exit 1; }
done
[[ -f $table ]] || { echo "mutants: $table is missing" >&2; exit 1; }

# A clean build of a testbench with --coverage is the unit model of make test
# file for file, so with the cache of dv/run_tests.sh each file is compiled
# once for both.
objcache=
if command -v ccache >/dev/null; then
  objcache=ccache
  export CCACHE_DIR CCACHE_DEPEND=1 CCACHE_NOCOMPRESS=1
  export CCACHE_SLOPPINESS=pch_defines,time_macros,include_file_mtime,include_file_ctime
  CCACHE_DIR=$(dirname "$build_root")/ccache
fi

# ----------------------------------------------------------------------------
# Table and waivers
# ----------------------------------------------------------------------------

ids=()
declare -A unit=() file=() line=() old=() new=() bench_dir=() test=()

while IFS=$'\t' read -r id row_unit row_file row_line _ _ row_old row_new row_bench row_test; do
  [[ -z $id || $id == \#* ]] && continue
  if [[ -z $row_test ]]; then
    echo "mutants: $table: row $id has missing fields" >&2
    exit 1
  fi
  if ((${#selected[@]})) && [[ " ${selected[*]} " != *" $id "* ]]; then
    continue
  fi
  ids+=("$id")
  unit[$id]=$row_unit
  file[$id]=$row_file
  line[$id]=$row_line
  old[$id]=$row_old
  new[$id]=$row_new
  bench_dir[$id]=$row_bench
  test[$id]=$row_test
done <"$table"
((${#ids[@]})) || { echo "mutants: no rows selected" >&2; exit 1; }

# Lines read "<id> | <reason>". At most two mutants may be waived.
declare -A waived=()
setup_errors=0
if [[ -f $waiver_file ]]; then
  while IFS= read -r entry || [[ -n $entry ]]; do
    [[ $entry =~ ^[[:space:]]*(#|$) ]] && continue
    if [[ ! $entry =~ ^[[:space:]]*(m[0-9]+)[[:space:]]*\|[[:space:]]*([^[:space:]].*)$ ]]; then
      echo "mutants: $waiver_file: unparsed line '$entry'" >&2
      setup_errors=$((setup_errors + 1))
      continue
    fi
    waived[${BASH_REMATCH[1]}]=${BASH_REMATCH[2]}
  done <"$waiver_file"
fi
if ((${#waived[@]} > 2)); then
  echo "mutants: $waiver_file waives ${#waived[@]} mutants, at most 2 are allowed" >&2
  setup_errors=$((setup_errors + 1))
fi

# ----------------------------------------------------------------------------
# Job pool
# ----------------------------------------------------------------------------

running=0
pool_wait() {
  while ((running >= jobs)); do
    wait -n
    running=$((running - 1))
  done
}
pool_drain() {
  wait
  running=0
}

# ----------------------------------------------------------------------------
# Copy, apply, build, run
# ----------------------------------------------------------------------------

make_copy() {
  local copy=$1
  rm -rf "$copy"
  mkdir -p "$copy"
  cp -r rtl dv sw "$copy/"
}

source dv/mutants/apply.sh

# Flags follow dv/run_tests.sh so that a mutant builds like the product, with
# its coverage flags under --coverage. With
# a second argument, the objects of that clean build are reused: only the
# generated files whose text differs are copied over them, so make compiles
# just the files that the mutant changes.
build_bench() {
  local copy=$1 dir=$2 reuse=${3:-}
  local bench file big
  local -a coverage_args=() big_files=()
  bench=tb_$(basename "$dir")
  ((coverage)) && coverage_args=(--coverage-line --coverage-user "$repo/dv/coverage/scope.vlt")
  (
    cd "$copy" &&
      verilator --cc --exe --main --assert --timing -j 2 --output-groups 8 -fno-gate \
        --x-assign unique --x-initial unique "${coverage_args[@]}" \
        --Mdir obj.new -o sim --top-module "$bench" \
        "$repo/syn/lint_waivers.vlt" "$repo/dv/common/shared_code.vlt" -f "$dir/tb.f" || exit 1

    # Files past 8 MB leave their groups and skip the precompiled header, as
    # in dv/run_tests.sh, so that they are the same compiles as there. The
    # slow header image waits for the fast one, as there.
    big_files=()
    while IFS= read -r big; do
      big_files+=("$big")
    done < <(find obj.new -maxdepth 1 -name '*.cpp' ! -name '*__Slow*' -size +8M -printf '%f\n')
    for big in "${big_files[@]}"; do
      sed -i "/^#include \"$big\"\$/d" obj.new/V"${bench}"_vm_classes_*.cpp
      grep -q "^  ${big%.cpp} \\\\\$" "obj.new/V${bench}_classes.mk" ||
        sed -i "/^VM_CLASSES_FAST += \\\\\$/a\\  ${big%.cpp} \\\\" "obj.new/V${bench}_classes.mk"
    done
    {
      echo "OPT_FAST = -O0"
      echo "OPT_SLOW = -O0"
      echo "OPT_GLOBAL = -O0"
      echo "OBJCACHE = $objcache"
      echo "V${bench}__pch.h.slow.gch: V${bench}__pch.h.fast.gch"
      for big in "${big_files[@]}"; do
        echo "${big%.cpp}.o: private VK_PCH_I_FAST = -include V${bench}__pch.h"
      done
    } >obj.new/opt.mk

    if [[ -n $reuse && -x $reuse/sim ]]; then
      cp -a "$reuse" obj || exit 1
      for file in obj.new/*; do
        cmp -s "$file" "obj/${file#obj.new/}" || cp "$file" obj/ || exit 1
      done
      rm -rf obj.new
    else
      mv obj.new obj
    fi
    make -C obj -j 2 -f "V$bench.mk" -f opt.mk sim
  ) >"$copy/build.log" 2>&1 && [[ -x $copy/obj/sim ]]
}

lint_bench() {
  local copy=$1 dir=$2
  local bench
  bench=tb_$(basename "$dir")
  (
    cd "$copy" &&
      verilator --lint-only --timing --top-module "$bench" \
        "$repo/syn/lint_waivers.vlt" -f "$dir/tb.f"
  ) >"$copy/build.log" 2>&1
}

# Internal records use the unit separator, since a detail may be empty and
# bash read collapses runs of tabs.
sep=$'\x1f'

# Verdict of one test as "<outcome><sep><detail>": pass, fail or timeout.
run_test() {
  local copy=$1 log=$2 args=$3
  local status verdict
  local -a argv
  read -ra argv <<<"$args"
  (
    cd "$copy" &&
      timeout -k 10 "$timeout_seconds" ./obj/sim +verilator+seed+1 +verilator+rand+reset+2 "${argv[@]}"
  ) >"$log" 2>&1 </dev/null
  status=$?
  verdict=$(grep -m1 -E '^FAIL([ :]|$)' "$log")
  if ((status == 124 || status == 137)); then
    printf 'timeout%sno verdict after %s s\n' "$sep" "$timeout_seconds"
  elif [[ -n $verdict ]]; then
    printf 'fail%s%s\n' "$sep" "$verdict"
  elif ((status != 0)); then
    printf 'fail%sexit status %s\n' "$sep" "$status"
  elif grep -qE '^PASS([ :]|$)' "$log"; then
    printf 'pass%s\n' "$sep"
  else
    printf 'fail%sno verdict line, exit status 0\n' "$sep"
  fi
}

# Result file: "<outcome><sep><detail><sep><line changed>".
mutant_job() {
  local id=$1
  local copy=$build_root/$id
  local changed verdict
  make_copy "$copy"
  if ! changed=$(apply_mutant "$copy/${file[$id]}" "${line[$id]}" "${old[$id]}" "${new[$id]}"); then
    printf 'line gone%s%s\n' "$sep" "$sep" >"$copy/result"
    return
  fi
  if ((check_only)); then
    if lint_bench "$copy" "${bench_dir[$id]}"; then
      printf 'applied%s%s%s\n' "$sep" "$sep" "$changed" >"$copy/result"
    else
      printf 'build error%ssee %s%s%s\n' "$sep" "$copy/build.log" "$sep" "$changed" >"$copy/result"
    fi
    return
  fi
  if ! build_bench "$copy" "${bench_dir[$id]}" "$build_root/base/$(basename "${bench_dir[$id]}")/obj"; then
    printf 'build error%ssee %s%s%s\n' "$sep" "$copy/build.log" "$sep" "$changed" >"$copy/result"
    rm -rf "$copy/obj"
    return
  fi
  verdict=$(run_test "$copy" "$copy/test.log" "${test[$id]}")
  case ${verdict%%"$sep"*} in
    pass) printf 'survived%s%s%s\n' "$sep" "$sep" "$changed" ;;
    fail) printf 'killed%s%s%s%s\n' "$sep" "${verdict#*"$sep"}" "$sep" "$changed" ;;
    *) printf 'timeout%s%s%s%s\n' "$sep" "${verdict#*"$sep"}" "$sep" "$changed" ;;
  esac >"$copy/result"
  ((keep)) || rm -rf "$copy/obj"
}

# Every test named in the table must pass without its mutant, or a kill would
# mean nothing. One clean build per testbench runs all of its named tests.
baseline_job() {
  local dir=$1 tests=$2
  local copy=$build_root/base/$(basename "$dir")
  local index=0 args
  make_copy "$copy"
  printf '%s' "$tests" >"$copy/tests"
  if ((check_only)); then
    if lint_bench "$copy" "$dir"; then
      sed "s/\$/${sep}pass${sep}/" "$copy/tests" >"$copy/results"
    else
      echo "build error" >"$copy/build.result"
    fi
    return
  fi
  if ! build_bench "$copy" "$dir"; then
    echo "build error" >"$copy/build.result"
    return
  fi
  while IFS= read -r args; do
    index=$((index + 1))
    printf '%s%s%s\n' "$args" "$sep" "$(run_test "$copy" "$copy/test$index.log" "$args")"
  done <"$copy/tests" >"$copy/results"
}

mkdir -p "$build_root"

declare -A baseline_failed=()
if ((baseline)); then
  declare -A bench_tests=()
  for id in "${ids[@]}"; do
    dir=${bench_dir[$id]}
    [[ $'\n'${bench_tests[$dir]:-} == *$'\n'"${test[$id]}"$'\n'* ]] ||
      bench_tests[$dir]+=${test[$id]}$'\n'
  done
  for dir in "${!bench_tests[@]}"; do
    echo "baseline $dir"
    pool_wait
    baseline_job "$dir" "${bench_tests[$dir]}" &
    running=$((running + 1))
  done
  pool_drain
  for dir in "${!bench_tests[@]}"; do
    copy=$build_root/base/$(basename "$dir")
    if [[ -f $copy/build.result || ! -f $copy/results ]]; then
      echo "baseline $dir: build error, see $copy/build.log" >&2
      while IFS= read -r args; do
        baseline_failed["$dir $args"]="testbench does not build"
      done <"$copy/tests"
      continue
    fi
    while IFS=$sep read -r args outcome detail; do
      if [[ $outcome != pass ]]; then
        echo "baseline $dir $args: $outcome ${detail}" >&2
        baseline_failed["$dir $args"]="$outcome without the mutant"
      fi
    done <"$copy/results"
  done
fi

for id in "${ids[@]}"; do
  [[ -n ${baseline_failed["${bench_dir[$id]} ${test[$id]}"]:-} ]] && continue
  echo "mutant $id ${unit[$id]}"
  pool_wait
  mutant_job "$id" &
  running=$((running + 1))
done
pool_drain
((keep)) || rm -rf "$build_root"/base/*/obj

# ----------------------------------------------------------------------------
# Report
# ----------------------------------------------------------------------------

killed=0
survived=0
build_errors=0
timeouts=0
gone=0
not_run=0
applied=0
unwaived=0
echo
for id in "${ids[@]}"; do
  where="${unit[$id]}:${line[$id]}"
  how="tb_$(basename "${bench_dir[$id]}") ${test[$id]}"
  reason=${baseline_failed["${bench_dir[$id]} ${test[$id]}"]:-}
  if [[ -n $reason ]]; then
    printf '%-5s %-11s %-24s %s (%s)\n' "$id" "not run" "$where" "$how" "$reason"
    not_run=$((not_run + 1))
    continue
  fi
  IFS=$sep read -r outcome detail changed <"$build_root/$id/result"
  [[ -n $changed && $changed != "${line[$id]}" ]] && where+=" (now ${changed})"
  note=${detail:+ ($detail)}
  case $outcome in
    killed) killed=$((killed + 1)) ;;
    survived)
      survived=$((survived + 1))
      if [[ -n ${waived[$id]:-} ]]; then
        note=" (waived: ${waived[$id]})"
      else
        unwaived=$((unwaived + 1))
      fi
      ;;
    "build error") build_errors=$((build_errors + 1)) ;;
    timeout) timeouts=$((timeouts + 1)) ;;
    "line gone") gone=$((gone + 1)) ;;
    applied) applied=$((applied + 1)) ;;
  esac
  printf '%-5s %-11s %-24s %s%s\n' "$id" "$outcome" "$where" "$how" "$note"
done

echo
((setup_errors)) && echo "mutants: $setup_errors errors in $waiver_file"
((gone)) && echo "mutants: $gone with their line gone"
((not_run)) && echo "mutants: $not_run not run, their testbench or test fails without the mutant"
if ((check_only)); then
  echo "mutants: $applied applied and linted, $build_errors build errors"
  ((setup_errors == 0 && gone == 0 && build_errors == 0))
  exit
fi
echo "mutants: $killed killed, $survived survived, $build_errors build errors, $timeouts timeouts"
((setup_errors == 0 && unwaived == 0 && build_errors == 0 && timeouts == 0 && gone == 0 && not_run == 0))
